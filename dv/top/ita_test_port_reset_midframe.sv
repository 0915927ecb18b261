// ita_test_port_reset_midframe: a port reset while the ingress aggregator reads a frame onto
// the core bus (ingress aggregator chapter, "Reset"). Learning on; a 1,500-byte frame from a new
// source address on port 1 to a known station on port 2. The MAC ports' reset is asserted a few
// core cycles after the frame's last beat has been accepted, while the core side still reads the
// frame's words (its head has already passed the parser and the resolver), and released after
// four control cycles. A frame cut by a reset is lost: it must not be learned (SEARCH of its
// source misses, LEARN_NEW unchanged), must not leave port 2 (no lookup-driven forward), and
// must be counted as one drop. The frame is withdrawn from the scoreboard and the
// model's learn of it undone before the checks, so that the checks above decide the verdict.
class ita_test_port_reset_midframe extends ita_test_base;
  localparam int unsigned SRC_PORT = 1;
  localparam int unsigned DST_PORT = 2;
  localparam int unsigned LEN = 1500;
  // Core cycles from the frame's last beat at the port to the reset: past the commit's
  // publication (about seven), well before the core side has read a 1,500-byte frame.
  localparam int unsigned RESET_DELAY = 12;

  function new(ita_env env);
    super.new("port_reset_midframe", env);
  endfunction

  // Drops of every reason, summed (packet counts); the frame is the only traffic.
  task automatic all_drops(output longint unsigned n);
    logic [63:0] v;
    n = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      env.regs.counter(1'b0, ita_counter_model::drop_idx(r, 0), v);
      n += v;
    end
  endtask

  virtual task body();
    ita_station                      to_dst;
    ita_frame                        f;
    ita_expect                       e;
    ita_pkg::ita_mac_entry_t         ent;
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] index;
    logic                     [47:0] sa;
    int unsigned                     new0;
    int unsigned                     new1;
    longint unsigned                 drops0;
    longint unsigned                 drops1;
    virtual ita_axis_if              vif;
    env.install_stations(1, 0);
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1, 1'b0);
    to_dst = null;
    foreach (env.stations[i]) begin
      if (env.stations[i].port == DST_PORT && env.stations[i].vid == 12'd1)
        to_dst = env.stations[i];
    end
    if (to_dst == null) begin
      ita_log::error("no station on the destination port");
      return;
    end
    env.seq[SRC_PORT].l2_only   = 1'b1;
    env.seq[SRC_PORT].fixed_len = LEN;
    env.seq[SRC_PORT].stations  = '{to_dst};
    env.seq[SRC_PORT].w_known   = 100;
    env.seq[SRC_PORT].w_unknown = 0;
    env.seq[SRC_PORT].w_cpu     = 0;
    env.seq[SRC_PORT].w_same    = 0;
    f                           = env.seq[SRC_PORT].next();
    sa                          = ita_learn_frames::station_mac(40, 1);
    for (int unsigned b = 0; b < 6; b++) f.data[6+b] = sa[47-8*b-:8];
    f.desc = {f.desc, " port-reset"};
    env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, new0);
    all_drops(drops0);
    vif = env.ports[SRC_PORT].drv.vif;
    env.ports[SRC_PORT].send(f);
    @(posedge vif.clk iff (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.tlast === 1'b1));
    // Both reset edges a fixed offset after a control-clock edge, as in ita_env's resets.
    cycles(RESET_DELAY);
    @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    env.ctl.port_rst_n = 1'b0;
    repeat (4) @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    env.ctl.port_rst_n = 1'b1;
    cycles(5000);
    env.service();
    // The frame's verdict: withdrawn from the scoreboard, its learn taken out of the model.
    e = null;
    foreach (env.verdicts[i]) if (env.verdicts[i].in.same_bytes(f)) e = env.verdicts[i];
    if (e == null) begin
      ita_log::error("the ingress monitor did not see the frame");
      return;
    end
    if (e.matched) ita_log::error($sformatf("the frame cut by the reset left port %0d", DST_PORT));
    e.optional = 1'b1;
    e.missing  = 1'b1;
    env.model.mac.remove(12'd1, sa);
    env.regs.mac_search(12'd1, sa, st, index, ent);
    if (st != ita_pkg::TBL_ERR_MISS) begin
      ita_log::error(
          $sformatf(
          "the frame cut by the reset was learned (SEARCH %s, index %0d)", st.name(), index));
    end
    env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, new1);
    if (new1 != new0)
      ita_log::error($sformatf("LEARN_NEW %0d after the reset, %0d before", new1, new0));
    if (env.model.n_learn_new > 0) env.model.n_learn_new--;
    all_drops(drops1);
    if (drops1 != drops0 + 1) begin
      ita_log::error($sformatf(
                     "%0d drops counted for the frame cut by the reset, expected 1", drops1 - drops0
                     ));
    end
    env.drain(20000, 2000000, 1'b1);
  endtask
endclass
