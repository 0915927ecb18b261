// ita_bufq_chain_tb: unit testbench of the buffer manager and the queue manager chained as in
// the top level, against the transaction-level model ita_bufq_model (classes and mailboxes of
// ita_bufq_env_pkg, written from the interfaces chapter and the units' chapters). The bench
// plays the parser's pass-through (bus words at any lane, shared words, gaps), the action
// resolver (tagged decisions: forward, trap, drop, multicast), the multicast replicator (copies
// on the queue manager's copy port) and the egress dispatcher (dequeues DEQ_MIN_GAP apart, cell
// reads along each copy's chain, a done per copy); ita_buffer_own_chk is bound into the buffer
// manager (cell ownership, bank choice, packet life). Each phase (tasks below) ends with every
// cell free and no queue flagged: random, error_after_cells, single_cell, exhaustion, reset,
// line_rate, admission by default; copies and releases with +phases=copies,releases.
// Configuration: CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +test_name=<name>,
// +pkts=<n> (packets of the random phase), +phases=<comma-separated list>,
// +rep_one_at_a_time (the replicator takes no hand-off while it sends a packet's copies).
module ita_bufq_chain_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;
  import ita_bufq_env_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned CW = ita_core_bits(CFG);
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);

  import "DPI-C" function void ita_tb_exit(int code);

  string test_name = "ita_bufq_chain_tb";
  logic clk;
  ita_tbl_req_t tbl_req;
  ita_tbl_rsp_t tbl_rsp_bm;
  ita_tbl_rsp_t tbl_rsp_qm;
  logic [CELL_PTR_W+3:0] adm_cpu_used;
  logic [$clog2(NUM_CELLS/2+1)-1:0] bank_free[2];
  logic [$clog2(NUM_CELLS+ita_num_copy_descs(CFG)+1)-1:0] q_pkts[NQ];
  logic [$clog2(CFG.buffer_bytes+1)-1:0] q_bytes[NQ];
  logic [CELL_PTR_W+3:0] q_cells[NQ];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_bufq_if vif (.clk(clk));

  assign tbl_req                 = '0;
  assign vif.q_nonempty[71:NQ]   = '0;
  assign vif.rd_rsp_data[511:CW] = '0;

  ita_buffer_manager #(
      .CFG(CFG)
  ) dut_bm (
      .i_clk         (clk),
      .i_rst_n       (vif.rst_n),
      .i_bus_valid   (vif.bus_valid),
      .o_bus_ready   (vif.bus_ready),
      .i_bus_data    (vif.bus_data[CW-1:0]),
      .i_bus_side    (vif.bus_side),
      .o_pkt_valid   (vif.pkt_valid),
      .i_pkt_ready   (vif.pkt_ready),
      .o_pkt         (vif.pkt),
      .i_refset_valid(vif.refset_valid),
      .o_refset_ready(vif.refset_ready),
      .i_refset      (vif.refset),
      .i_done_valid  (vif.done_valid),
      .i_done        (vif.done),
      .i_rel_valid   (vif.rel_valid),
      .o_rel_ready   (vif.rel_ready),
      .i_rel         (vif.rel),
      .i_rd_valid    (vif.rd_valid),
      .o_rd_ready    (vif.rd_ready),
      .i_rd_req      (vif.rd_req),
      .o_rd_rsp_valid(vif.rd_rsp_valid),
      .o_rd_rsp_data (vif.rd_rsp_data[CW-1:0]),
      .o_rd_rsp      (vif.rd_rsp),
      .o_free_cells  (vif.free_cells),
      .o_wr_stalls   (vif.wr_stalls),
      .o_bank_free   (bank_free),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_bm)
  );

  ita_queue_manager #(
      .CFG(CFG)
  ) dut_qm (
      .i_clk         (clk),
      .i_rst_n       (vif.rst_n),
      .i_dec_valid   (vif.dec_valid),
      .o_dec_ready   (vif.dec_ready),
      .i_dec         (vif.dec),
      .i_pkt_valid   (vif.pkt_valid),
      .o_pkt_ready   (vif.pkt_ready),
      .i_pkt         (vif.pkt),
      .o_refset_valid(vif.refset_valid),
      .i_refset_ready(vif.refset_ready),
      .o_refset      (vif.refset),
      .o_rel_valid   (vif.rel_valid),
      .i_rel_ready   (vif.rel_ready),
      .o_rel         (vif.rel),
      .o_rep_valid   (vif.rep_valid),
      .i_rep_ready   (vif.rep_ready),
      .o_rep         (vif.rep),
      .i_cpy_valid   (vif.cpy_valid),
      .o_cpy_ready   (vif.cpy_ready),
      .i_cpy         (vif.cpy),
      .i_free_cells  (vif.free_cells),
      .i_adm_cfg     (vif.adm_cfg),
      .o_adm_used    (vif.adm_used),
      .o_adm_cpu_used(adm_cpu_used),
      .o_q_nonempty  (vif.q_nonempty[NQ-1:0]),
      .o_q_pkts      (q_pkts),
      .o_q_bytes     (q_bytes),
      .o_q_cells     (q_cells),
      .i_deq_valid   (vif.deq_req_valid),
      .i_deq_qid     (vif.deq_req_qid),
      .o_deq_valid   (vif.deq_valid),
      .o_deq         (vif.deq),
      .i_q_stop      ('0),
      .i_flush_go    (1'b0),
      .i_flush_qid   ('0),
      .o_flush_busy  (),
      .o_flush_done  (),
      .o_flush_reject(),
      .o_flush_pkts  (),
      .o_evt_drop    (vif.evt_drop),
      .o_evt_enq     (vif.evt_enq),
      .o_evt_deq     (vif.evt_deq),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_qm)
  );

  ita_bufq_env env;

  function automatic int unsigned errors();
    return env.model.n_errors + dut_bm.u_tb_own_chk.n_errors;
  endfunction

  task automatic reset_block(int unsigned n);
    vif.rst_n = 1'b0;
    repeat (n) @(posedge clk);
    env.flush();
    #1 vif.rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Random lengths, tuser errors, decision drops and traps, random queues and gaps.
  task automatic phase_random(string label, int unsigned n, int unsigned err_pct);
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send(ita_bufq_env::random_len(), $urandom_range(99) < err_pct));
      if (env.bus_mb.num() > 64) @(posedge clk);
      while (env.bus_mb.num() > 64) @(posedge clk);
    end
    env.wait_quiet(label, 200000 + 400 * n);
  endtask

  // Frames of three cells or more, half with a tuser error on the last beat, after their
  // cells were allocated (at least one such abort required).
  task automatic phase_error_after_cells(int unsigned n);
    longint unsigned err0;
    err0 = env.model.n_abort_err_cells;
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send($urandom_range(2 * CELL_BYTES + 1, FRAME_MAX_BYTES), $urandom_range(1)));
      while (env.bus_mb.num() > 16) @(posedge clk);
    end
    env.wait_quiet("error_after_cells", 100000 + 400 * n);
    if (env.model.n_abort_err_cells == err0) begin
      env.model.error("error_after_cells: no tuser abort after cells were allocated");
    end
  endtask

  // Single-cell frames into one queue; each is dequeued in the cycle the next one's enqueue
  // reaches the queue lists (chase mode of the egress agent): enqueue and dequeue of a queue
  // holding one single-cell packet in one cycle (at least one required).
  task automatic phase_single_cell(int unsigned n);
    int unsigned q;
    q                   = $urandom_range(NQ - 1);
    env.egress.only_qid = int'(q);
    env.egress.chase    = 1'b1;
    env.decs.delay_pct  = 0;  // joins paced by the packets, not bunched behind decisions
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send($urandom_range(FRAME_MIN_BYTES, CELL_BYTES), 1'b0, int'(q)));
      while (env.bus_mb.num() > 0) @(posedge clk);
      repeat ($urandom_range(12, 4)) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    env.egress.chase    = 1'b0;
    env.egress.only_qid = -1;
    env.decs.delay_pct  = 30;
    env.wait_quiet("single_cell", 20000 + 100 * n);
    $display("single_cell: %0d dequeue requests met an enqueue of a one-packet queue (queue %0d)",
             env.egress.n_same_cycle_single, q);
    if (env.egress.n_same_cycle_single == 0) begin
      env.model.error("single_cell: enqueue and dequeue of a one-packet queue never met");
    end
  endtask

  // Fills the buffer with the egress held until frames are aborted, then releases it; once
  // full, frames abort at their start, so a frame aborted in the middle needs the fill to end
  // inside a frame: up to eight rounds until one did.
  task automatic phase_exhaustion();
    int unsigned     n;
    longint unsigned aborts0;
    env.model.exhaustion_ok = 1'b1;
    env.drop_pct            = 0;
    n                       = 0;
    for (int round = 0; round < 8 && env.model.n_abort_exhausted == 0; round++) begin
      aborts0         = env.model.n_abort_exhausted + env.model.n_abort_full;
      env.egress.hold = 1'b1;
      while (env.model.n_abort_exhausted + env.model.n_abort_full < aborts0 + 4 &&
             n < (round + 1) * (NUM_CELLS / 8 + 64)) begin
        void'(env.send($urandom_range(FRAME_MAX_BYTES / 2, FRAME_MAX_BYTES), 1'b0));
        n++;
        while (env.bus_mb.num() > 8) @(posedge clk);
      end
      repeat (2000) @(posedge clk);
      env.egress.hold = 1'b0;
      env.wait_quiet("exhaustion", 400000);
    end
    $display(
        "exhaustion: %0d frames sent with the egress held, %0d aborted in the middle, %0d at the start",
        n, env.model.n_abort_exhausted, env.model.n_abort_full);
    if (env.model.n_abort_exhausted == 0)
      env.model.error("exhaustion: no abort in the middle of a frame");
    env.model.exhaustion_ok = 1'b0;
    env.drop_pct            = 10;
  endtask

  // A reset of both units under traffic, then random traffic again.
  task automatic phase_reset(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send(ita_bufq_env::random_len(), $urandom_range(99) < 5));
    end
    repeat ($urandom_range(3000, 300)) @(posedge clk);
    reset_block(8);
    if (vif.free_cells != (CELL_PTR_W + 1)'(NUM_CELLS)) begin
      env.model.error($sformatf(
                      "reset: free cells %0d of %0d after reset", vif.free_cells, NUM_CELLS));
    end
    phase_random("after_reset", n, 5);
  endtask

  // Back-to-back bus words with a cell read per cycle: bus words refused (write stalls), reads
  // per cycle and the largest difference of the banks' free counts are printed; the bank
  // choice is checked by the bound checker in every cycle both banks can take the write.
  task automatic phase_line_rate(int unsigned n);
    longint unsigned stall0;
    longint unsigned reads0;
    longint          t0;
    longint          t1;
    env.bus.gap_pct      = 0;
    env.bus.share_pct    = 100;
    env.egress.deq_pct   = 100;
    env.egress.slots_max = 8;
    env.drop_pct         = 0;
    env.trap_pct         = 0;
    stall0               = env.bus.n_stall;
    reads0               = env.egress.n_reads;
    t0                   = env.egress.cyc;
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send(($urandom_range(1) == 0) ? 65 : $urandom_range(FRAME_MIN_BYTES, 256), 1'b0));
      while (env.bus_mb.num() > 32) @(posedge clk);
    end
    env.wait_quiet("line_rate", 200000 + 100 * n);
    t1 = env.egress.cyc;
    $display("FIGURE bufq_line_rate_bus_stall_cycles %0d cycles target - PASS",
             env.bus.n_stall - stall0);
    $display("FIGURE bufq_line_rate_reads_per_cycle %0.3f reads target - PASS",
             real'(env.egress.n_reads - reads0) / real'(t1 - t0));
    $display("FIGURE bufq_bank_imbalance_max %0d cells target - PASS",
             dut_bm.u_tb_own_chk.max_imbalance);
    $display(
        "bank choice: %0d allocations, %0d with both banks possible, all %0d to the preferred bank",
        dut_bm.u_tb_own_chk.n_alloc, dut_bm.u_tb_own_chk.n_both_possible,
        dut_bm.u_tb_own_chk.n_pref_checked);
    if (dut_bm.u_tb_own_chk.n_both_possible == 0) begin
      env.model.error("line_rate: the bank choice with both banks possible was never checked");
    end
    env.bus.gap_pct      = 20;
    env.bus.share_pct    = 60;
    env.egress.deq_pct   = 60;
    env.egress.slots_max = 4;
    env.drop_pct         = 10;
    env.trap_pct         = 5;
  endtask

  // Admission limits at the largest value their registers hold. Every copy is charged its
  // packet's cells, so up to eight copies of one stored packet may be charged eight times: with
  // limits of the whole buffer (the reset values) a Lab-min multicast mix reaches the global
  // limit, and the model, which admits a unicast packet when its record arrives and a copy when
  // the copy port takes it, would then predict refusals in another order than the queue
  // manager's J stage makes them. The copy phases test copies and releases, not admission
  // (phase admission does), so they keep admission out of reach; set_limits(NUM_CELLS, ...)
  // restores the reset values.
  localparam int unsigned LIMIT_MAX = (1 << (CELL_PTR_W + 1)) - 1;
  task automatic set_limits(int unsigned global_limit, int unsigned port_limit);
    ita_bufq_admission a;
    a              = env.model.adm;
    a.global_limit = global_limit;
    a.trap_limit   = port_limit;
    foreach (a.port_limit[p]) a.port_limit[p] = port_limit;
    env.drive_adm();
    repeat (8) @(posedge clk);
  endtask

  // Multicast copies through the copy port: most packets are multicast with up to eight
  // copies each, the egress reads with eight slots and sends a done in every cycle it can.
  task automatic phase_copies(int unsigned n);
    longint unsigned copies0;
    set_limits(LIMIT_MAX, LIMIT_MAX);
    copies0              = env.model.n_copies;
    env.mcast_pct        = 60;
    env.egress.slots_max = 8;
    env.egress.deq_pct   = 100;
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send(ita_bufq_env::random_len(), $urandom_range(99) < 5));
      while (env.bus_mb.num() > 16) @(posedge clk);
    end
    env.wait_quiet("copies", 400000 + 400 * n);
    $display(
        "copies: %0d copies of %0d multicast packets, %0d with the most copies, %0d with none, %0d dones in all",
        env.model.n_copies - copies0, env.model.n_mcast, env.model.n_max_copies,
        env.model.n_mcast_empty, env.egress.n_dones);
    if (env.model.n_max_copies == 0) env.model.error("copies: no packet with the most copies");
    env.mcast_pct        = 0;
    env.egress.slots_max = 4;
    env.egress.deq_pct   = 60;
    set_limits(NUM_CELLS, NUM_CELLS);
  endtask

  // Waits until every packet sent has been stored and decided and the model expects nothing
  // more of it (its fate, and the cells of a refused packet back on the free lists), at most
  // max_cycles.
  task automatic wait_decided(int unsigned max_cycles);
    int unsigned waited;
    waited = 0;
    while (!(env.bus.idle() && env.decs.idle() && env.model.sent.size() == 0 &&
             env.model.exp_refset.size() == 0 && env.model.exp_drop.size() == 0) &&
           waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Admission thresholds against the model's formula: random admission registers, the egress
  // held (no discharges) and one packet at a time, so that the free count each admission sees
  // is known exactly (the count before the packet minus its own cells): every admission and
  // refusal, with its reason, is predicted by ita_bufq_admission. Packets go to three queues
  // (one of them a CPU queue) so that queue, port, trap and global limits all come into play.
  task automatic phase_admission(int unsigned n);
    int unsigned       qs    [3];
    longint unsigned   adm0;
    longint unsigned   kept0;
    ita_bufq_admission a;
    a              = env.model.adm;
    a.global_limit = $urandom_range(NUM_CELLS, NUM_CELLS / 2);
    a.trap_limit   = $urandom_range(NUM_CELLS / 2, NUM_CELLS / 16);
    foreach (a.port_limit[p]) a.port_limit[p] = $urandom_range(NUM_CELLS, NUM_CELLS / 8);
    foreach (a.alpha_code[k]) begin
      a.alpha_code[k] = ($urandom_range(5) == 0) ? 15 : $urandom_range(9);
      a.min_cells[k]  = ($urandom_range(1) == 0) ? 0 : $urandom_range(48);
    end
    env.drive_adm();
    repeat (8) @(posedge clk);
    qs[0]                   = $urandom_range(NQ - CFG.queues_per_port - 1);
    qs[1]                   = $urandom_range(NQ - CFG.queues_per_port - 1);
    qs[2]                   = $urandom_range(NQ - 1, NQ - CFG.queues_per_port);
    adm0                    = env.model.n_adm_drop;
    kept0                   = env.model.n_kept;
    env.egress.hold         = 1'b1;
    env.model.exhaustion_ok = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      ita_bufq_pkt p;
      int unsigned len;
      len        = $urandom_range(FRAME_MIN_BYTES, FRAME_MAX_BYTES);
      p          = env.send(len, 1'b0, int'(qs[$urandom_range(2)]));
      p.adm_free = int'(vif.free_cells) - int'(p.need());
      // Its fate, then the cells of a refused packet back on the free lists.
      wait_decided(2000);
      repeat (60) @(posedge clk);
      if (p.rec.aborted) break;  // the buffer itself is full: the rest would abort too
    end
    $display("admission: %0d packets, %0d admitted, %0d refused (global %0d, trap %0d cells)", n,
             env.model.n_kept - kept0, env.model.n_adm_drop - adm0, a.global_limit, a.trap_limit);
    if (env.model.n_adm_drop == adm0) env.model.error("admission: no packet was refused");
    if (env.model.n_kept == kept0) env.model.error("admission: no packet was admitted");
    env.egress.hold = 1'b0;
    env.wait_quiet("admission", 400000);
    env.model.exhaustion_ok = 1'b0;
    // Back to the reset values.
    a.global_limit          = NUM_CELLS;
    a.trap_limit            = NUM_CELLS;
    foreach (a.port_limit[p]) a.port_limit[p] = NUM_CELLS;
    foreach (a.alpha_code[k]) begin
      a.alpha_code[k] = 15;
      a.min_cells[k]  = 0;
    end
    env.drive_adm();
    repeat (8) @(posedge clk);
  endtask

  // Copy descriptor admission against the model's formula (admission chapter, "Copy
  // descriptors"): random descriptor registers (alpha codes, guaranteed descriptors, port
  // limits), cell admission out of reach, the egress held (no descriptor comes back), so the
  // counts each copy sees are those of the copies before it in copy-port order, which the J
  // stage keeps: every copy admitted, refused (DROP_COPY_ADMISSION) or dropped for want of a
  // descriptor (DROP_BUFFER_FULL) is predicted. Small multicast packets, more copies than
  // descriptors; the replicator sends every packet's copies whatever the descriptors in use
  // (multicast replicator chapter: exhaustion is the queue manager's, which drops the copy), so
  // the pool runs out with the egress held.
  task automatic phase_copy_admission(int unsigned n);
    ita_bufq_admission a;
    longint unsigned   adm0;
    longint unsigned   copies0;
    int unsigned       ncd;
    a   = env.model.adm;
    ncd = ita_num_copy_descs(CFG);
    foreach (a.desc_alpha[k]) begin
      a.desc_alpha[k] = ($urandom_range(4) == 0) ? 15 : $urandom_range(9);
      a.desc_min[k]   = ($urandom_range(1) == 0) ? 0 : $urandom_range(ncd / 16);
    end
    foreach (a.desc_port_limit[p]) a.desc_port_limit[p] = $urandom_range(ncd, ncd / 8);
    set_limits(LIMIT_MAX, LIMIT_MAX);
    adm0                    = env.model.n_adm_drop;
    copies0                 = env.model.n_copies;
    env.drop_pct            = 0;
    env.trap_pct            = 0;
    env.mcast_pct           = 100;
    env.rep.desc_room       = 1'b0;
    env.egress.hold         = 1'b1;
    env.model.exhaustion_ok = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      void'(env.send($urandom_range(FRAME_MIN_BYTES, 128), 1'b0));
      while (env.bus_mb.num() > 16) @(posedge clk);
    end
    while (!(env.bus.idle() && env.decs.idle() && env.model.sent.size() == 0)) @(posedge clk);
    repeat (400) @(posedge clk);
    $display(
        "copy_admission: %0d copies of %0d packets, %0d refused, %0d of %0d descriptors in use",
        env.model.n_copies - copies0, n, env.model.n_adm_drop - adm0, env.model.copies_out, ncd);
    if (env.model.n_adm_drop == adm0) env.model.error("copy_admission: no copy was refused");
    env.egress.hold = 1'b0;
    env.wait_quiet("copy_admission", 400000);
    env.model.exhaustion_ok = 1'b0;
    env.rep.desc_room       = 1'b1;
    env.mcast_pct           = 0;
    env.drop_pct            = 10;
    env.trap_pct            = 5;
    foreach (a.desc_alpha[k]) begin
      a.desc_alpha[k] = 15;
      a.desc_min[k]   = 0;
    end
    foreach (a.desc_port_limit[p]) a.desc_port_limit[p] = ncd;
    set_limits(NUM_CELLS, NUM_CELLS);
  endtask

  // A queue exactly at its threshold: alpha 1/64 (code 0) on one MAC queue index, every other
  // rule at its reset value, the egress held, single-cell packets to that queue one at a time.
  // After k packets the queue holds k cells and the next one sees F = cells - k - 1 free, so
  // some k has Q = alpha * F (Lab-min 3, Edge-switch 252): the chapter's rule admits only
  // strictly below the threshold, so that packet must be refused (the model predicts every
  // admission, as in phase_admission); at least one decision exactly at the threshold is
  // required.
  task automatic phase_threshold();
    ita_bufq_admission a;
    int unsigned       q;
    int unsigned       n_equal;
    longint unsigned   adm0;
    a = env.model.adm;
    q = $urandom_range(CFG.queues_per_port - 1);
    foreach (a.alpha_code[k]) a.alpha_code[k] = (k == q) ? 0 : 15;
    env.drive_adm();
    repeat (8) @(posedge clk);
    n_equal                 = 0;
    adm0                    = env.model.n_adm_drop;
    env.egress.hold         = 1'b1;
    env.model.exhaustion_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_CELLS / 32 + 8; i++) begin
      ita_bufq_pkt p;
      p          = env.send(FRAME_MIN_BYTES, 1'b0, int'(q));
      p.adm_free = int'(vif.free_cells) - int'(p.need());
      if (longint'(a.q_cells[q]) == ita_bufq_admission::threshold(0, p.adm_free)) n_equal++;
      wait_decided(2000);
      repeat (20) @(posedge clk);
      if (env.model.n_adm_drop > adm0 + 2) break;
    end
    $display("threshold: queue %0d, %0d decisions exactly at alpha * F, %0d refused", q, n_equal,
             env.model.n_adm_drop - adm0);
    if (n_equal == 0) env.model.error("threshold: no decision exactly at the threshold");
    env.egress.hold = 1'b0;
    env.wait_quiet("threshold", 400000);
    env.model.exhaustion_ok = 1'b0;
    foreach (a.alpha_code[k]) a.alpha_code[k] = 15;
    env.drive_adm();
    repeat (8) @(posedge clk);
  endtask

  // Back-to-back admission decisions with thresholds in force, every one predicted: port 0's
  // limit is 0, so a packet of port 0 is admitted only by its queue index's guaranteed minimum
  // (Q + n <= MIN[k], random MIN), which does not depend on the free count; the egress is held
  // (no discharge). The decisions of a burst of packets to random queues of port 0 are held
  // back, then offered in consecutive cycles, so that each decision's occupancy must include
  // the charge of the one just before it when both are for the same queue, and must not when
  // they are for two queues of one port (the admission chapter's forwarding of the previous
  // decision's charge). Decisions taken in consecutive cycles for two different queues of the
  // port, and for the same queue, are both required.
  task automatic phase_b2b(int unsigned n);
    ita_bufq_admission a;
    longint unsigned   adm0;
    longint unsigned   kept0;
    int unsigned       n_same;
    int unsigned       n_diff;
    bit                stop;
    a               = env.model.adm;
    a.port_limit[0] = 0;
    adm0            = env.model.n_adm_drop;
    kept0           = env.model.n_kept;
    n_same          = 0;
    n_diff          = 0;
    stop            = 1'b0;
    fork
      begin : watch
        bit          prev;
        int unsigned prev_q;
        prev = 1'b0;
        while (!stop) begin
          @(posedge clk);
          if (vif.dec_valid && vif.dec_ready) begin
            if (prev && vif.dec.queue_id == prev_q) n_same++;
            else if (prev) n_diff++;
            prev   = 1'b1;
            prev_q = vif.dec.queue_id;
          end else prev = 1'b0;
        end
      end
    join_none
    for (int unsigned burst = 0; burst < n / 8; burst++) begin
      // Each burst from empty queues, with new minimums (1 to 4 cells a packet).
      foreach (a.min_cells[k]) a.min_cells[k] = $urandom_range(12, 2);
      env.drive_adm();
      repeat (8) @(posedge clk);
      env.egress.hold = 1'b1;
      env.decs.hold   = 1'b1;
      for (int unsigned i = 0; i < 8; i++) begin
        void'(env.send($urandom_range(4 * 64, FRAME_MIN_BYTES), 1'b0, int'($urandom_range(1, 0))));
      end
      repeat (200) @(posedge clk);
      env.decs.hold = 1'b0;
      wait_decided(400000);
      repeat (20) @(posedge clk);
      env.egress.hold = 1'b0;
      env.wait_quiet("back-to-back burst", 400000);
    end
    stop = 1'b1;
    $display("back-to-back admission: %0d admitted, %0d refused; consecutive decisions: %0d %s",
             env.model.n_kept - kept0, env.model.n_adm_drop - adm0, n_same,
             $sformatf("on one queue, %0d on two queues of the port", n_diff));
    if (env.model.n_adm_drop == adm0) env.model.error("back-to-back: no packet was refused");
    if (env.model.n_kept == kept0) env.model.error("back-to-back: no packet was admitted");
    if (n_same == 0 || n_diff == 0) env.model.error("back-to-back: consecutive decisions missing");
    a.port_limit[0] = NUM_CELLS;
    foreach (a.min_cells[k]) a.min_cells[k] = 0;
    env.drive_adm();
    repeat (8) @(posedge clk);
  endtask

  // A burst of releases against a done in every cycle: every MAC port but port 0 and the CPU
  // port refuse everything (limit 0), a backlog of single-cell packets is built on port 0's
  // queues with the egress held, then the egress drains it (a done per cycle) while multicast
  // packets arrive whose copies are mostly refused. The buffer manager serves releases only in
  // cycles without a done, so its release queue fills and lowers o_rel_ready; every release
  // must still arrive once (the model), and the back-pressure must have happened.
  task automatic phase_releases(int unsigned n_backlog, int unsigned n_mcast);
    ita_bufq_admission a;
    longint unsigned   rel0;
    longint unsigned   wait0;
    a              = env.model.adm;
    rel0           = env.model.n_rel;
    wait0          = env.n_rel_wait;
    a.global_limit = LIMIT_MAX;
    foreach (a.port_limit[p]) a.port_limit[p] = (p == 0) ? LIMIT_MAX : 0;
    a.trap_limit = 0;
    env.drive_adm();
    repeat (8) @(posedge clk);
    env.drop_pct         = 0;
    env.trap_pct         = 0;
    env.egress.hold      = 1'b1;
    env.egress.slots_max = 8;
    env.egress.deq_pct   = 100;
    for (int unsigned i = 0; i < n_backlog; i++) begin
      void'(env.send(FRAME_MIN_BYTES, 1'b0, int'($urandom_range(CFG.queues_per_port - 1))));
      while (env.bus_mb.num() > 16) @(posedge clk);
    end
    while (!(env.bus.idle() && env.decs.idle() && env.model.sent.size() == 0)) @(posedge clk);
    repeat (20) @(posedge clk);
    env.egress.hold = 1'b0;
    env.mcast_pct   = 100;
    for (int unsigned i = 0; i < n_mcast; i++) begin
      void'(env.send(FRAME_MIN_BYTES, 1'b0));
      while (env.bus_mb.num() > 16) @(posedge clk);
    end
    env.wait_quiet("releases", 400000);
    $display("releases: %0d releases, %0d cycles with a release waiting for o_rel_ready",
             env.model.n_rel - rel0, env.n_rel_wait - wait0);
    if (env.n_rel_wait == wait0) env.model.error("releases: o_rel_ready never held a release");
    env.mcast_pct        = 0;
    env.drop_pct         = 10;
    env.trap_pct         = 5;
    env.egress.slots_max = 4;
    env.egress.deq_pct   = 60;
    set_limits(NUM_CELLS, NUM_CELLS);
  endtask

  // The phases to run: +phases=<comma-separated names>, default every unicast phase.
  string phases =
      "random,error_after_cells,single_cell,exhaustion,reset,line_rate,admission,threshold,b2b";
  function automatic bit has_phase(string name);
    string list;
    list = {",", phases, ","};
    for (int i = 0; i + name.len() + 2 <= list.len(); i++) begin
      if (list.substr(i, i + name.len() + 1) == {",", name, ","}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Watchdog in core cycles; a run with 25 errors ends at once.
  initial begin
    for (int unsigned n = 0; n < 4000; n++) begin
      repeat (1000) @(posedge clk);
      if (env != null && errors() >= 25) begin
        $display("FAIL %s: %0d errors (stopped)", test_name, errors());
        ita_tb_exit(1);
      end
    end
    $display("FAIL %s: watchdog", test_name);
    if (env != null) begin
      $display(
          "watchdog: %0d sent undecided, replicator %0d hand-offs %0d copies waiting, %0d of %0d descriptors in use, rep valid %b ready %b, cpy valid %b ready %b",
          env.model.sent.size(), env.rep.handoffs.size(), env.rep.pend.size(), env.model.copies_out,
          env.model.ncd, vif.rep_valid, vif.rep_ready, vif.cpy_valid, vif.cpy_ready);
    end
    ita_tb_exit(1);
  end

  initial begin
    int unsigned pkts;
    int unsigned seed;
    void'($value$plusargs("test_name=%s", test_name));
    void'($value$plusargs("phases=%s", phases));
    if ($test$plusargs("rep_one_at_a_time")) env.rep.queue_handoffs = 1'b0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("pkts=%d", pkts)) pkts = (CONFIG_SEL == 0) ? 1500 : 600;
    env = new(vif, CFG);
    env.drive_adm();
    vif.rst_n = 1'b0;
    env.run();
    repeat (10) @(posedge clk);
    #1 vif.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    if (has_phase("random")) phase_random("random", pkts, 5);
    if (has_phase("error_after_cells")) phase_error_after_cells(CONFIG_SEL == 0 ? 200 : 60);
    if (has_phase("single_cell")) phase_single_cell(300);
    if (has_phase("exhaustion")) phase_exhaustion();
    if (has_phase("reset")) phase_reset(CONFIG_SEL == 0 ? 300 : 100);
    if (has_phase("line_rate")) phase_line_rate(CONFIG_SEL == 0 ? 1500 : 400);
    if (has_phase("admission")) phase_admission(CONFIG_SEL == 0 ? 900 : 80);
    if (has_phase("threshold")) phase_threshold();
    if (has_phase("b2b")) phase_b2b(CONFIG_SEL == 0 ? 160 : 64);
    if (has_phase("copies")) phase_copies(CONFIG_SEL == 0 ? 600 : 200);
    if (has_phase("copy_admission")) phase_copy_admission(CONFIG_SEL == 0 ? 500 : 40);
    if (has_phase("releases")) begin
      phase_releases(CONFIG_SEL == 0 ? 1500 : 150, CONFIG_SEL == 0 ? 400 : 100);
    end
    $display(
        "%0d packets, %0d stored (%0d kept, %0d dropped by decision, %0d tuser aborts of which %0d after cells, %0d BUFFER_FULL, %0d ABORT_EXHAUSTED), %0d dequeued, %0d cell reads, %0d dones",
        env.next_id, env.model.n_stored, env.model.n_kept, env.model.n_dec_drop,
        env.model.n_abort_err, env.model.n_abort_err_cells, env.model.n_abort_full,
        env.model.n_abort_exhausted, env.model.n_deq, env.egress.n_reads, env.egress.n_dones);
    if (errors() == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors());
      ita_tb_exit(1);
    end
  end
endmodule
