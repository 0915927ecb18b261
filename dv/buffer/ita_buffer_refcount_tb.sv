// ita_buffer_refcount_tb: unit testbench of the buffer manager's reference counts
// (ita_buffer_refcount), written from the buffer manager chapter ("Reference counts") and the
// interfaces chapter ("Reference counts"). The bench plays the queue manager (refsets of 0 to
// NA + 1 copies with random back-pressure, releases held until o_rel_ready takes them) and
// the egress dispatcher (dones), over a small pool of head cells so that a head cell is freed
// and set again within a few cycles. References are taken in the cycle after their refset at the
// earliest, a done and a release of the same packet often come in one cycle, and phases run
// a done and a release in every cycle (the release queue fills and o_rel_ready falls).
// Checks against the bench's own count of the references it has presented: a packet with
// copies = 0 leaves on o_zero_* once with its head and cells; every other packet leaves on
// o_free_* or o_rel_free_* exactly once, with its head and cells, after its last reference was
// presented and never before; at the end nothing is left and o_busy is low. The bench plays
// the walker's release job slots: a random credit with at most REL_SLOTS reservations; a
// reserve only with the credit, a settle only of a reservation, a release job only with its
// settle. A reset under traffic starts a clean phase.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +test_name=<name>.
module ita_buffer_refcount_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;
  import ita_buffer_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned MAX_COPIES = NA + 1;
  localparam int unsigned HEADS = 24;  // head cells in use: small, so that heads are reused
  localparam int unsigned PHASE_CYCLES = 6000;
  localparam int unsigned REL_SLOTS = 8;

  import "DPI-C" function void ita_tb_exit(int code);

  string             test_name = "ita_buffer_refcount_tb";

  logic              clk;
  logic              rst_n;
  logic              refset_valid;
  logic              refset_ready;
  ita_refset_t       refset;
  logic              done_valid;
  ita_tx_done_t      done;
  logic              rel_valid;
  logic              rel_ready;
  ita_tx_done_t      rel;
  logic              xq_room;
  logic              zero_valid;
  ita_buf_free_job_t zero_job;
  logic              free_valid;
  ita_buf_free_job_t free_job;
  logic              rel_credit;
  logic              rel_reserve;
  logic              rel_settle;
  logic              rel_free_valid;
  ita_buf_free_job_t rel_free_job;
  int unsigned       rel_rsv = 0;  // reservations held by the DUT
  logic              busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_buffer_refcount #(
      .CFG(CFG)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_refset_valid  (refset_valid),
      .o_refset_ready  (refset_ready),
      .i_refset        (refset),
      .i_done_valid    (done_valid),
      .i_done          (done),
      .i_rel_valid     (rel_valid),
      .o_rel_ready     (rel_ready),
      .i_rel           (rel),
      .i_xq_room       (xq_room),
      .o_zero_valid    (zero_valid),
      .o_zero_job      (zero_job),
      .o_free_valid    (free_valid),
      .o_free_job      (free_job),
      .i_rel_credit    (rel_credit),
      .o_rel_reserve   (rel_reserve),
      .o_rel_settle    (rel_settle),
      .o_rel_free_valid(rel_free_valid),
      .o_rel_free_job  (rel_free_job),
      .o_busy          (busy)
  );

  int errors = 0;
  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Packet state by head cell (the bench's own bookkeeping)
  // ------------------------------------------------------------------------------------------

  typedef enum int {
    H_FREE,    // not in use: may get a refset
    H_QUEUED,  // refset offered, not yet taken
    H_LIVE,    // refset taken: references may be presented
    H_DRAINED  // every reference presented: waits for its free job
  } head_state_e;

  head_state_e st[HEADS];
  int unsigned copies[HEADS];
  int unsigned left[HEADS];  // references not yet presented
  logic [CELL_CNT_W-1:0] cells[HEADS];
  longint unsigned taken_cyc[HEADS];  // cycle the refset was taken

  longint unsigned cycle = 0;
  int unsigned n_freed = 0;
  int unsigned n_zero = 0;
  int unsigned n_merged = 0;  // cycles with a done and a release of one packet
  int unsigned n_both = 0;  // cycles with a done and a release
  int unsigned n_rel_wait = 0;  // cycles with o_rel_ready low
  int unsigned n_next_cycle = 0;  // references presented the cycle after the refset
  int unsigned done_pct = 40;
  int unsigned rel_pct = 20;
  int unsigned refset_pct = 60;
  bit quiesce = 1'b0;  // no new refsets

  function automatic void clear_heads();
    for (int h = 0; h < HEADS; h++) begin
      st[h]   = H_FREE;
      left[h] = 0;
    end
  endfunction

  // Free a head whose last reference was presented and whose job came back.
  function automatic void check_free(ita_buf_free_job_t job, bit zero);
    automatic int h = int'(job.head);
    if (h >= HEADS) begin
      fail($sformatf("free job for head cell %0d, never set", h));
      return;
    end
    if (zero) begin
      if (st[h] != H_LIVE || copies[h] != 0)
        fail($sformatf("zero job for head %0d (state %0d, copies %0d)", h, st[h], copies[h]));
    end else if (st[h] != H_DRAINED) begin
      fail(
          $sformatf(
          "head %0d freed with %0d of %0d references left (state %0d)", h, left[h], copies[h], st[h]
          ));
    end
    if (job.count != cells[h])
      fail($sformatf("head %0d freed with %0d cells, set with %0d", h, job.count, cells[h]));
    st[h] = H_FREE;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Drivers (queue manager and egress dispatcher)
  // ------------------------------------------------------------------------------------------

  int queued_head = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      refset_valid <= 1'b0;
      done_valid   <= 1'b0;
      rel_valid    <= 1'b0;
      rel_credit   <= 1'b0;
      rel_rsv     = 0;
      queued_head = -1;
    end else begin
      int dh;
      int rh;
      bit rel_hold;
      // Responses of this cycle first: the outputs were sampled before the edge.
      if (zero_valid) begin
        check_free(zero_job, 1'b1);
        n_zero++;
      end
      if (free_valid) begin
        check_free(free_job, 1'b0);
        n_freed++;
      end
      if (rel_free_valid) begin
        if (!rel_settle) fail("release job without its settle");
        check_free(rel_free_job, 1'b0);
        n_freed++;
      end
      if (free_valid && rel_free_valid) fail("free job on both outputs in one cycle");
      if (rel_reserve && !rel_credit) fail("release credit taken while not granted");
      if (rel_settle && rel_rsv == 0) fail("release settled without a reservation");
      rel_rsv = rel_rsv + int'(rel_reserve) - int'(rel_settle);
      // Refset handshake of the cycle that ends now.
      if (refset_valid && refset_ready) begin
        automatic int h = int'(refset.head_cell);
        st[h]        = H_LIVE;
        taken_cyc[h] = cycle;
        queued_head  = -1;
      end
      if (!rel_ready) n_rel_wait++;
      // New refset: keep valid and payload until taken.
      if (queued_head < 0 && !quiesce && $urandom_range(99) < refset_pct) begin
        automatic int h = $urandom_range(HEADS - 1);
        if (st[h] == H_FREE) begin
          st[h]     = H_QUEUED;
          copies[h] = ($urandom_range(3) == 0) ? 0 : $urandom_range(MAX_COPIES, 1);
          if ($urandom_range(7) == 0) copies[h] = MAX_COPIES;
          left[h]     = copies[h];
          cells[h]    = CELL_CNT_W'($urandom_range(FRAME_MAX_CELLS, 1));
          queued_head = h;
          refset_valid      <= 1'b1;
          refset.head_cell  <= CELL_PTR_W'(h);
          refset.cell_count <= cells[h];
          refset.copies     <= (PORT_W + 1)'(copies[h]);
        end
      end
      if (queued_head < 0) refset_valid <= 1'b0;
      // Done and release: references of live packets whose refset was taken before now.
      dh = -1;
      rh = -1;
      if ($urandom_range(99) < done_pct) begin
        automatic int h = $urandom_range(HEADS - 1);
        if (st[h] == H_LIVE && left[h] > 0) dh = h;
      end
      // A release is held (valid and payload) until o_rel_ready takes it.
      rel_hold = rel_valid && !rel_ready;
      if (!rel_hold && $urandom_range(99) < rel_pct) begin
        automatic int h = ($urandom_range(1) == 0 && dh >= 0) ? dh : $urandom_range(HEADS - 1);
        if (st[h] == H_LIVE && left[h] > ((h == dh) ? 1 : 0)) rh = h;
      end
      done_valid <= (dh >= 0);
      if (!rel_hold) rel_valid <= (rh >= 0);
      if (dh >= 0) begin
        done.head_cell  <= CELL_PTR_W'(dh);
        done.cell_count <= cells[dh];
        left[dh]--;
        if (taken_cyc[dh] == cycle) n_next_cycle++;
      end
      if (rh >= 0) begin
        rel.head_cell  <= CELL_PTR_W'(rh);
        rel.cell_count <= cells[rh];
        left[rh]--;
        if (taken_cyc[rh] == cycle) n_next_cycle++;
      end
      if (dh >= 0 && rh >= 0) n_both++;
      if (dh >= 0 && dh == rh) n_merged++;
      for (int h = 0; h < HEADS; h++) begin
        if (st[h] == H_LIVE && copies[h] != 0 && left[h] == 0) st[h] = H_DRAINED;
      end
      if (dh < 0) done <= ita_tx_done_t'($urandom);
      if (rh < 0 && !rel_hold) rel <= ita_tx_done_t'($urandom);
      xq_room    <= ($urandom_range(3) != 0);
      rel_credit <= ($urandom_range(3) != 0) && (rel_rsv < REL_SLOTS);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  task automatic drain(string label);
    int unsigned waited = 0;
    quiesce  = 1'b1;
    done_pct = 60;
    rel_pct  = 30;
    while (waited < 20000) begin
      bit open = 1'b0;
      for (int h = 0; h < HEADS; h++) if (st[h] != H_FREE) open = 1'b1;
      if (!open && !busy) break;
      @(posedge clk);
      waited++;
    end
    for (int h = 0; h < HEADS; h++)
      if (st[h] != H_FREE)
        fail($sformatf(
             "%s: head %0d not freed (state %0d, %0d of %0d references left)",
             label,
             h,
             st[h],
             left[h],
             copies[h]
             ));
    if (busy) fail($sformatf("%s: o_busy high after the drain", label));
    $display("%s: freed %0d, zero %0d, done+release cycles %0d (same packet %0d)", label, n_freed,
             n_zero, n_both, n_merged);
    quiesce = 1'b0;
  endtask

  task automatic run_phase(string label, int unsigned dpct, int unsigned rpct, int unsigned spct);
    done_pct   = dpct;
    rel_pct    = rpct;
    refset_pct = spct;
    repeat (PHASE_CYCLES) @(posedge clk);
    drain(label);
  endtask

  initial begin
    void'($value$plusargs("test_name=%s", test_name));
    rst_n = 1'b0;
    clear_heads();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_phase("random", 40, 20, 60);
    run_phase("dones every cycle, releases every cycle", 100, 100, 90);
    run_phase("releases only", 0, 100, 90);
    run_phase("dones only", 100, 0, 90);
    // Reset under traffic: the unit starts clean; the bench forgets its packets.
    done_pct   = 80;
    rel_pct    = 80;
    refset_pct = 80;
    repeat (777) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_heads();
    rst_n <= 1'b1;
    @(posedge clk);
    run_phase("after reset", 60, 40, 70);
    if (n_merged < 50)
      fail($sformatf("only %0d cycles with a done and a release of one packet", n_merged));
    if (n_rel_wait < 10) fail($sformatf("o_rel_ready low in only %0d cycles", n_rel_wait));
    if (n_next_cycle < 20)
      fail($sformatf("only %0d references presented the cycle after their refset", n_next_cycle));
    $display("o_rel_ready low %0d cycles, references the cycle after their refset %0d", n_rel_wait,
             n_next_cycle);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
  end

  initial begin
    #50ms;
    $display("FAIL %s: watchdog", test_name);
    ita_tb_exit(1);
  end

endmodule
