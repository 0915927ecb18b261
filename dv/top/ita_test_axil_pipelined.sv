// ita_test_axil_pipelined: the AXI4-Lite slave with several reads and writes in flight
// (control unit chapter, "AXI4-Lite slave"; the AMBA AXI4-Lite rules: one response per access,
// write responses in the order of the writes, read data in the order of the reads). Random
// sequences of reads and writes go out through the pipelined master (ita_axil_master, random
// valid delays and ready, and back to back), every one against its expected answer from the
// register reference: the identification and configuration values, SLVERR with zero data on
// unmapped addresses, SCRATCH and PORT_VLAN writes (read back after each sequence: the last
// write of the sequence), TBL_CMD accesses in the middle of a sequence (a TBL_PORT_CFG read,
// answered by the control unit, and a TBL_COUNTER read, answered by its owner) followed by
// further writes, whose responses must stay in order behind it. Required: at least four reads
// and two writes seen in flight at once.
class ita_test_axil_pipelined extends ita_test_base;
  int unsigned sequences;

  function new(ita_env env, int unsigned sequences);
    super.new("axil_pipelined", env);
    this.sequences = sequences;
  endfunction

  virtual task body();
    logic        [31:0] cfg_ports;
    logic        [31:0] id_v;
    int unsigned        n_checked;
    env.regs.wr(ita_reg_addr_pkg::A_TBL_INDEX, 32'h0);
    env.regs.rd(ita_reg_addr_pkg::A_ID, id_v);
    env.regs.rd(ita_reg_addr_pkg::A_CFG_PORTS, cfg_ports);
    if (id_v !== 32'h4954_4153) ita_log::error($sformatf("ID %08x", id_v));
    n_checked = 0;
    for (int unsigned s = 0; s < sequences; s++) begin
      ita_axil_seq        q;
      logic        [31:0] last_scratch;
      logic        [11:0] last_vid;
      bit                 wrote_scratch;
      bit                 wrote_vid;
      int unsigned        n;
      q             = new();
      wrote_scratch = 1'b0;
      wrote_vid     = 1'b0;
      n             = $urandom_range(16, 64);
      for (int unsigned i = 0; i < n; i++) begin
        unique case ($urandom_range(
            9
        ))
          0:       q.add_read(ita_reg_addr_pkg::A_ID, 32'h4954_4153, ita_reg_addr_pkg::OKAY);
          1:       q.add_read(ita_reg_addr_pkg::A_CFG_PORTS, cfg_ports, ita_reg_addr_pkg::OKAY);
          2:       q.add_read(16'h0FF0, '0, ita_reg_addr_pkg::SLVERR);  // unmapped
          3:       q.add_write(16'h0FF4, $urandom(), ita_reg_addr_pkg::SLVERR);  // unmapped
          4, 5: begin
            last_scratch  = $urandom();
            wrote_scratch = 1'b1;
            q.add_write(ita_reg_addr_pkg::A_SCRATCH, last_scratch, ita_reg_addr_pkg::OKAY);
          end
          6: begin
            last_vid  = 12'($urandom_range(1, 4094));
            wrote_vid = 1'b1;
            q.add_write(ita_regs::port_vlan_addr(0), 32'(last_vid), ita_reg_addr_pkg::OKAY);
          end
          7: begin
            // TBL_CMD go: a TBL_PORT_CFG read (the control unit) or a TBL_COUNTER read (its
            // owner); the writes after it must wait for its answer.
            ita_pkg::ita_table_e t;
            t = ($urandom_range(1) == 0) ? ita_pkg::TBL_PORT_CFG : ita_pkg::TBL_COUNTER;
            q.add_write(ita_reg_addr_pkg::A_TBL_CMD, {
                        1'b1, 20'h0, 3'(ita_pkg::TBL_OP_READ), 3'h0, 5'(t)},
                        ita_reg_addr_pkg::OKAY);
          end
          default: q.add_read(ita_reg_addr_pkg::A_VERSION, 32'h0001_0000, ita_reg_addr_pkg::OKAY);
        endcase
      end
      env.axil.max_delay = (s % 3 == 0) ? 0 : $urandom_range(1, 4);
      env.axil.ready_pct = $urandom_range(30, 100);
      q.run(env.axil);
      n_checked += q.addr.size();
      void'(q.check($sformatf("sequence %0d", s)));
      // The writes took effect in their order.
      if (wrote_scratch) begin
        logic [31:0] v;
        env.regs.rd(ita_reg_addr_pkg::A_SCRATCH, v);
        if (v !== last_scratch)
          ita_log::error(
              $sformatf(
              "sequence %0d: SCRATCH %08x, expected the last write %08x", s, v, last_scratch));
      end
      if (wrote_vid) begin
        logic [31:0] v;
        env.regs.rd(ita_regs::port_vlan_addr(0), v);
        if (v[11:0] !== last_vid)
          ita_log::error($sformatf(
                         "sequence %0d: PORT_VLAN[0] %03x, expected %03x", s, v[11:0], last_vid));
      end
    end
    env.axil.max_delay = 3;
    env.axil.ready_pct = 70;
    ita_log::info($sformatf(
                  "%0d accesses checked; at most %0d reads and %0d writes in flight",
                  n_checked,
                  env.axil.max_rd_inflight,
                  env.axil.max_wr_inflight
                  ));
    if (env.axil.max_rd_inflight < 4)
      ita_log::error($sformatf(
                     "at most %0d reads in flight, required at least 4", env.axil.max_rd_inflight));
    if (env.axil.max_wr_inflight < 2)
      ita_log::error(
          $sformatf("at most %0d writes in flight, required at least 2", env.axil.max_wr_inflight));
  endtask
endclass
