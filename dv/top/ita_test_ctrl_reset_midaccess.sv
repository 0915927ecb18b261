// ita_test_ctrl_reset_midaccess: control-clock and core resets in the middle of accesses
// (control unit chapter, "Timeouts and resets"; register reference, "General rules").
// Control reset: a pipelined sequence of reads and writes (constant registers, SCRATCH, an
// unmapped address, TBL_CMD reads of TBL_COUNTER answered by the counter engine) is cut by a
// control reset of four to six control cycles at a random point, so that the core side still
// holds or produces answers for accesses of before the reset; the slave's tags restart. The
// sequence that follows must get its own answers only: ID and CFG_PORTS values, SCRATCH as
// written before the reset (the core side is not reset), SLVERR with zero data for the
// unmapped address, OKAY for SCRATCH writes and for TBL_CMD. 60 rounds with the reset point
// and length drawn anew; in the last ten the next sequence starts within three cycles of the
// release, while the block's synchronized reset may still hold (no transfer may be lost).
// Core reset: accesses issued while the core is held in reset answer SLVERR within 64 control
// cycles (not after the control side's timeout of 8,192), and the block answers normally once
// the core has left reset.
class ita_test_ctrl_reset_midaccess extends ita_test_base;
  int unsigned rounds;

  function new(ita_env env, int unsigned rounds);
    super.new("ctrl_reset_midaccess", env);
    this.rounds = rounds;
  endfunction

  // One sequence: n accesses drawn from the kinds above (no SCRATCH write), with their
  // expected answers.
  function automatic ita_axil_seq make_seq(int unsigned n, logic [31:0] scratch,
                                           logic [31:0] cfg_ports);
    ita_axil_seq q;
    q = new();
    for (int unsigned i = 0; i < n; i++) begin
      unique case ($urandom_range(
          5
      ))
        0: q.add_read(ita_reg_addr_pkg::A_ID, 32'h4954_4153, ita_reg_addr_pkg::OKAY);
        1: q.add_read(ita_reg_addr_pkg::A_SCRATCH, scratch, ita_reg_addr_pkg::OKAY);
        2: q.add_read(16'h0FF0, '0, ita_reg_addr_pkg::SLVERR);
        3: q.add_write(16'h0FF4, $urandom(), ita_reg_addr_pkg::SLVERR);
        4:
        q.add_write(ita_reg_addr_pkg::A_TBL_CMD, {
                    1'b1, 20'h0, 3'(ita_pkg::TBL_OP_READ), 3'h0, 5'(ita_pkg::TBL_COUNTER)},
                    ita_reg_addr_pkg::OKAY);
        default: q.add_read(ita_reg_addr_pkg::A_CFG_PORTS, cfg_ports, ita_reg_addr_pkg::OKAY);
      endcase
    end
    return q;
  endfunction

  virtual task body();
    logic        [31:0] cfg_ports;
    logic        [31:0] scratch;
    int unsigned        n_bad;
    int unsigned        n_cut;
    env.regs.rd(ita_reg_addr_pkg::A_CFG_PORTS, cfg_ports);
    env.regs.wr(ita_reg_addr_pkg::A_TBL_INDEX, 32'h0);
    n_bad = 0;
    n_cut = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      ita_axil_seq cut;
      ita_axil_seq after;
      int unsigned cut_at;
      scratch = $urandom();
      env.regs.wr(ita_reg_addr_pkg::A_SCRATCH, scratch);
      // The sequence that the reset cuts (it writes no SCRATCH: SCRATCH keeps its value).
      cut                = make_seq(24, scratch, cfg_ports);
      env.axil.max_delay = 0;
      env.axil.ready_pct = $urandom_range(20, 100);
      cut_at             = $urandom_range(2, 30);
      fork
        cut.run(env.axil);
        begin
          repeat (cut_at) @(posedge env.ctl.ctrl_clk);
          #(100ps);
          env.ctl.ctrl_rst_n = 1'b0;
          repeat ($urandom_range(4, 6)) @(posedge env.ctl.ctrl_clk);
          #(100ps);
          env.ctl.ctrl_rst_n = 1'b1;
        end
      join
      n_cut++;
      // The next sequence starts four to eight cycles after the release, once the block's
      // synchronized reset has ended too; in the last ten rounds zero to three, while it may
      // still be in reset (its ready stays low then: no transfer may be lost).
      repeat ((r + 10 < rounds) ? $urandom_range(
          4, 8
      ) : $urandom_range(
          0, 3
      ))
      @(posedge env.ctl.ctrl_clk);
      // The sequence after the reset: every answer its own.
      after = make_seq(32, scratch, cfg_ports);
      after.run(env.axil);
      n_bad += after.check($sformatf("round %0d (reset after %0d cycles)", r, cut_at));
    end
    env.axil.max_delay = 3;
    env.axil.ready_pct = 70;
    ita_log::info($sformatf(
                  "%0d control resets in a sequence, %0d wrong answers after them", n_cut, n_bad));
    // Core reset: accesses while the core is held in reset answer SLVERR at once.
    begin
      logic   [31:0] v;
      logic   [ 1:0] rr;
      logic   [ 1:0] wr;
      longint        c0;
      longint        c1;
      @(posedge env.ctl.ctrl_clk);
      #(100ps);
      env.ctl.core_rst_n = 1'b0;
      repeat (16) @(posedge env.ctl.ctrl_clk);
      c0 = longint'(env.axil.vif.cyc);
      env.axil.read(ita_reg_addr_pkg::A_ID, v, rr);
      env.axil.write(ita_reg_addr_pkg::A_TBL_CMD, {
                     1'b1, 20'h0, 3'(ita_pkg::TBL_OP_READ), 3'h0, 5'(ita_pkg::TBL_COUNTER)}, 4'hF,
                     wr);
      c1 = longint'(env.axil.vif.cyc);
      if (rr !== ita_reg_addr_pkg::SLVERR || v !== 32'h0 || wr !== ita_reg_addr_pkg::SLVERR)
        ita_log::error(
            $sformatf(
            "in a core reset: read %0d %08x, TBL_CMD write %0d; expected SLVERR", rr, v, wr));
      if (c1 - c0 > 128)
        ita_log::error(
            $sformatf("in a core reset: two accesses took %0d control cycles, limit 128", c1 - c0));
      ita_log::info($sformatf("two accesses in a core reset answered in %0d control cycles", c1 - c0
                    ));
    end
    env.apply_reset();
    repeat (50) @(posedge env.ctl.ctrl_clk);
    begin
      logic [31:0] v;
      env.regs.rd(ita_reg_addr_pkg::A_ID, v);
      if (v !== 32'h4954_4153) ita_log::error($sformatf("after the core reset: ID %08x", v));
    end
  endtask
endclass
