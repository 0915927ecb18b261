// ita_test_obs_base: what the observability tests share: reads of the watermarks, histogram
// bins, capture entries and trace records through the table access, each checked against the
// observability model (ita_obs_model), the interrupt checks, and the waits for a quiet switch
// (no frame in flight, so that the moment of a register write does not matter to the model).
class ita_test_obs_base extends ita_test_base;
  ita_obs_model    om;
  ita_obs_regs     orr;
  // Figures of the checks, for the required-check bookkeeping of the tests.
  longint unsigned n_wm_reads;
  longint unsigned n_wm_nonzero;
  longint unsigned n_bin_reads;
  longint unsigned n_bin_nonzero;
  longint unsigned n_cap_entries_checked;
  longint unsigned n_trace_checked;

  function new(string name, ita_env env);
    super.new(name, env);
    om                    = env.model.obs;
    orr                   = env.obs_regs;
    n_wm_reads            = 0;
    n_wm_nonzero          = 0;
    n_bin_reads           = 0;
    n_bin_nonzero         = 0;
    n_cap_entries_checked = 0;
    n_trace_checked       = 0;
  endfunction

  // Traffic of every kind: pct_faults percent each of tuser errors, runts and invalid source
  // addresses, destinations known, unknown, the CPU port and the ingress port; egress
  // back-pressure of ready_pct percent and pause on every other port.
  function void mixed_traffic(int unsigned pct_faults, int unsigned ready_pct, bit pause);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = pct_faults;
      env.seq[p].pct_runt     = pct_faults;
      env.seq[p].pct_smac_bad = pct_faults;
      env.seq[p].w_known      = 70;
      env.seq[p].w_unknown    = 10;
      env.seq[p].w_cpu        = 10;
      env.seq[p].w_same       = 10;
    end
    foreach (env.ports[p]) begin
      env.ports[p].sink.ready_pct = ready_pct;
      env.ports[p].sink.pause_en  = pause && (p % 2 == 1);
    end
    env.cpu.sink.ready_pct = ready_pct;
  endfunction

  // Every egress ready again, no pause.
  function void egress_free();
    foreach (env.ports[p]) begin
      env.ports[p].sink.ready_pct = 100;
      env.ports[p].sink.pause_en  = 1'b0;
    end
    env.cpu.sink.ready_pct = 100;
  endfunction

  function longint now();
    return ita_obs_probe::now;
  endfunction

  // Waits until every driver has sent its frames and nothing has been dequeued for idle cycles.
  task automatic quiet(int unsigned idle = 400);
    longint unsigned last;
    int unsigned     still;
    still = 0;
    last  = ita_obs_probe::n_deq;
    while (still < idle || env.drivers_pending() != 0) begin
      cycles(50);
      if (ita_obs_probe::n_deq != last || env.drivers_pending() != 0) begin
        still = 0;
        last  = ita_obs_probe::n_deq;
      end else begin
        still += 50;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Watermarks
  // ---------------------------------------------------------------------------------------

  // One watermark read (TBL_WATERMARK index) against the model's range.
  task automatic wm_read(input int unsigned index, input string when, output longint unsigned cells,
                         output longint unsigned bytes);
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] d;
    int                               w;
    string                            s;
    w = om.wm.widx(index);
    if (w < 0) begin
      ita_log::error($sformatf("%s: watermark index 0x%0x is outside the model", when, index));
      return;
    end
    om.wm.read_begin(w);
    orr.tbl_read(ita_obs_regs::TBL_WATERMARK, index, st, d);
    cells = d[31:0];
    bytes = d[63:32];
    s     = om.wm.read_end(w, cells, bytes);
    n_wm_reads++;
    if (cells != 0) n_wm_nonzero++;
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("%s: watermark 0x%0x read: status %s", when, index, st.name()));
    end else if (d[127:64] != '0) begin
      ita_log::error($sformatf(
                     "%s: watermark 0x%0x: bits 127:64 %0x, expected 0", when, index, d[127:64]));
    end
    if (s != "") ita_log::error($sformatf("%s: watermark 0x%0x:%s", when, index, s));
  endtask

  // Every watermark: queues, ports, buffer. Returns the highest buffer cells read.
  task automatic wm_read_all(input string when, output longint unsigned buf_cells);
    longint unsigned c;
    longint unsigned b;
    int unsigned     nq;
    nq = ita_pkg::ita_num_queues(env.cfg);
    env.bulk_begin();
    for (int unsigned q = 0; q < nq; q++) wm_read(q, when, c, b);
    for (int unsigned p = 0; p <= env.np; p++) wm_read(32'h100 + p, when, c, b);
    wm_read(32'h200, when, buf_cells, b);
    env.bulk_end();
  endtask

  // ---------------------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------------------

  // Every bin of every queue (live or the last snapshot) against the model, read as rows of
  // TBL_HIST through the fast path (one FAST_INDEX write, the index advancing by one bin).
  task automatic hist_check(input bit snap, input string when);
    longint unsigned         n     [];
    longint unsigned         b     [];
    int unsigned             nq;
    int unsigned             n_bad;
    logic            [127:0] row   [$ ];
    bit                      ok    [$ ];
    nq    = ita_pkg::ita_num_queues(env.cfg);
    n_bad = 0;
    if (snap) om.hist.snapshot(n, b);
    else om.hist.live(n, b);
    env.bulk_begin();
    env.regs.rows_fast(ita_pkg::TBL_HIST, int'(snap) << 12, nq * 8, 1, row, ok);
    env.bulk_end();
    for (int unsigned i = 0; i < nq * 8; i++) begin
      logic [127:0] d;
      d = row[i];
      n_bin_reads++;
      if (d[63:0] != 0) n_bin_nonzero++;
      if (!ok[i] || d[63:0] != n[i] || d[127:64] != b[i]) begin
        n_bad++;
        if (n_bad <= 10) begin
          ita_log::error($sformatf(
                         "%s: %s bin %0d of queue %0d: %s, %0d copies %0d bytes, model %0d copies %0d bytes",
                         when,
                         snap ? "snapshot" : "live",
                         i % 8,
                         i / 8,
                         ok[i] ? "OKAY" : "an error response",
                         d[63:0],
                         d[127:64],
                         n[i],
                         b[i]
                         ));
        end
      end
    end
    if (n_bad == 0) begin
      ita_log::info(
          $sformatf(
          "%s: %0d %s histogram bins match the model", when, nq * 8, snap ? "snapshot" : "live"));
    end
  endtask

  // A snapshot taken while quiet, marked in the model.
  task automatic snapshot_quiet(bit clear);
    env.regs.snapshot(clear);
    om.hist.mark_snapshot(now(), clear);
  endtask

  task automatic set_hist_cfg(int unsigned base, int unsigned shift);
    orr.hist_cfg(base, shift);
    om.hist.mark_cfg(now(), base, shift);
  endtask

  // ---------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------

  // IRQ_RAW bits 8:6 against the expected ones; IRQ_STATUS and o_irq with bit 7 masked (bits 6
  // and 8 enabled); then cleared, and o_irq low again.
  task automatic irq_expect(string when, bit trig, bit done, bit trace_done);
    logic [31:0] v;
    logic [ 2:0] exp_v;
    orr.irq_raw(v);
    exp_v = {trace_done, done, trig};
    if (v[8:6] != exp_v) begin
      ita_log::error($sformatf(
                     "%s: IRQ_RAW[8:6] %b, expected %b (trace done, capture done, trigger)",
                     when,
                     v[8:6],
                     exp_v
                     ));
    end
    orr.wr(ita_reg_addr_pkg::A_IRQ_ENABLE, 32'h140);
    orr.rd(ita_reg_addr_pkg::A_IRQ_STATUS, v);
    if (v[8:6] != (exp_v & 3'b101))
      ita_log::error(
          $sformatf(
          "%s: IRQ_STATUS[8:6] %b with bit 7 masked, expected %b", when, v[8:6], exp_v & 3'b101));
    repeat (8) @(posedge env.ctl.ctrl_clk);
    if (env.axil.vif.irq !== |(exp_v & 3'b101))
      ita_log::error($sformatf(
                     "%s: o_irq %b, expected %b", when, env.axil.vif.irq, |(exp_v & 3'b101)));
    orr.irq_clear(32'h1C0);
    orr.irq_raw(v);
    if (v[8:6] != 3'b000)
      ita_log::error($sformatf("%s: IRQ_RAW[8:6] %b after clearing", when, v[8:6]));
    repeat (8) @(posedge env.ctl.ctrl_clk);
    if (env.axil.vif.irq !== 1'b0) ita_log::error($sformatf("%s: o_irq high after clearing", when));
    orr.wr(ita_reg_addr_pkg::A_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------------------

  task automatic cap_set_key(logic [511:0] match, logic [511:0] mask);
    orr.cap_key(match, mask);
    om.cap.match = match;
    om.cap.mask  = mask;
  endtask

  task automatic cap_arm(bit ring, bit freeze_en, bit trace_en, int unsigned post);
    orr.cap_config(ring, freeze_en, trace_en, post);
    om.cap.mode_ring = ring;
    om.cap.freeze_en = freeze_en;
    om.cap.trace_en  = trace_en;
    om.cap.post      = post;
    orr.cap_arm(ring, freeze_en, trace_en);
    om.cap.arm();
  endtask

  // CAP_STATUS, CAP_INDEX and CAP_MATCHES against the model.
  task automatic cap_check_status(string when);
    logic [31:0] st;
    logic [31:0] ix;
    logic [31:0] m;
    logic [31:0] ex_ix;
    logic [31:0] ex_st;
    orr.rd(ita_reg_addr_pkg::A_CAP_STATUS, st);
    orr.rd(ita_reg_addr_pkg::A_CAP_INDEX, ix);
    orr.rd(ita_reg_addr_pkg::A_CAP_MATCHES, m);
    ex_st = om.cap.status_word();
    ex_ix = om.cap.index_word();
    // Until full, a full buffer's write index may read as CAP_ENTRIES or as 0 (the chapter
    // names the next entry; there is none). wrapped is set in ring mode only.
    if (!om.cap.mode_ring && om.cap.count == om.cap.entries && ix[8:0] == 9'(om.cap.entries))
      ex_ix[8:0] = ix[8:0];
    if (st != ex_st) ita_log::error($sformatf("%s: CAP_STATUS %08x, model %08x", when, st, ex_st));
    if (ix != ex_ix) ita_log::error($sformatf("%s: CAP_INDEX %08x, model %08x", when, ix, ex_ix));
    if (m != 32'(om.cap.n_matches))
      ita_log::error($sformatf("%s: CAP_MATCHES %0d, model %0d", when, m, om.cap.n_matches));
  endtask

  // One entry: the header bytes the frame has (hdr_bytes) and the metadata, its cycle that of
  // the decision handshake.
  task automatic cap_check_entry(int unsigned i, string when);
    ita_obs_cap_model::entry_t         e;
    ita_pkg::ita_tbl_status_e          st;
    logic                      [127:0] d;
    logic                      [127:0] mexp;
    logic                      [127:0] mcare;
    longint                            cyc;
    longint                            dc;
    int unsigned                       nb;
    e  = om.cap.ent[i];
    nb = e.hdr.size();
    for (int unsigned w = 0; w < 8 && 16 * w < nb; w++) begin
      orr.tbl_read(ita_obs_regs::TBL_CAPTURE, i * 16 + w, st, d);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("%s: entry %0d word %0d: %s", when, i, w, st.name()));
      for (int unsigned k = 0; k < 16 && 16 * w + k < nb; k++) begin
        if (d[8*k+:8] != e.hdr[16*w+k]) begin
          ita_log::error($sformatf(
                         "%s: entry %0d (decision %0d) byte %0d: %02x, frame %02x",
                         when,
                         i,
                         e.frame_no,
                         16 * w + k,
                         d[8*k+:8],
                         e.hdr[16*w+k]
                         ));
          break;
        end
      end
    end
    orr.tbl_read(ita_obs_regs::TBL_CAPTURE, i * 16 + 8, st, d);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("%s: entry %0d metadata: %s", when, i, st.name()));
    mexp         = e.meta;
    mcare        = '1;
    mcare[55:32] = '0;
    if (((d ^ mexp) & mcare) != '0) begin
      ita_log::error($sformatf(
                     "%s: entry %0d (decision %0d) metadata %032x, model %032x (diff %032x)",
                     when,
                     i,
                     e.frame_no,
                     d,
                     mexp,
                     (d ^ mexp) & mcare
                     ));
    end
    cyc = longint'(d[55:32]);
    dc  = (cyc - e.dec_now) & ((longint'(1) << 24) - 1);
    if (dc != 0) begin
      ita_log::error($sformatf(
                     "%s: entry %0d cycle %0d, decision handshake at %0d",
                     when,
                     i,
                     cyc,
                     e.dec_now & ((longint'(1) << 24) - 1)
                     ));
    end
    n_cap_entries_checked++;
  endtask

  task automatic cap_check_entries(string when);
    env.bulk_begin();
    for (int unsigned i = 0; i < om.cap.count; i++) cap_check_entry(i, when);
    env.bulk_end();
  endtask

  // ---------------------------------------------------------------------------------------
  // Tracer
  // ---------------------------------------------------------------------------------------

  task automatic trace_read(input int unsigned rec, output logic [127:0] w[8]);
    for (int unsigned i = 0; i < 8; i++) begin
      ita_pkg::ita_tbl_status_e st;
      orr.tbl_read(ita_obs_regs::TBL_TRACE, rec * 8 + i, st, w[i]);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("trace record %0d word %0d: %s", rec, i, st.name()));
    end
  endtask

  task automatic trace_status(output logic [31:0] v);
    orr.rd(ita_reg_addr_pkg::A_TRACE_STATUS, v);
  endtask
endclass
