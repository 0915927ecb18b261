// ita_buffer_rel_jobs: the free walker's release job queue with its slot credits.
// A release alone enters the reference-count pipeline only with a credit (o_credit): it
// reserves one of SLOTS slots (i_reserve) and settles it when its result is known (i_settle),
// pushing the freed packet's job into the reserved slot (i_push_valid, only with i_settle) or
// giving the slot back. Entries plus reservations never pass SLOTS, so a push always finds room;
// the walker pops jobs (o_valid/o_job, i_pop).
// Latency: a job pushed in cycle t is valid from t + 1; a slot popped or given back in t gives
// a credit from t + 1.
// Handshakes: i_reserve only with o_credit (o_credit from registers); i_settle only while a
// reservation is held; i_pop only with o_valid.
module ita_buffer_rel_jobs
  import ita_buffer_pkg::*;
#(
    parameter  int unsigned SLOTS   = 8,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // slot credits of the reference-count pipeline
    output logic              o_credit,      // a slot is free (from registers)
    input  logic              i_reserve,     // takes the credit (pulse)
    input  logic              i_settle,      // a reservation ends (pulse)
    input  logic              i_push_valid,  // ... into its slot, with i_settle
    input  ita_buf_free_job_t i_push_job,
    // jobs to the walker
    output logic              o_valid,
    output ita_buf_free_job_t o_job,
    input  logic              i_pop,
    // a job or a reservation is held
    output logic              o_busy
);

  if (SLOTS < 1) begin : g_check_slots
    $error("%m: SLOTS (%0d) must be at least 1", SLOTS);
  end

  logic               full;
  logic               empty;
  logic               unused_almost_full;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] rsv_r;  // slots reserved by operations in flight
  logic [  COUNT_W:0] taken;  // entries plus reservations

  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_free_job_t)),
      .DEPTH(SLOTS)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push_valid),
      .i_data       (i_push_job),
      .o_full       (full),
      .o_almost_full(unused_almost_full),
      .o_valid      (o_valid),
      .o_data       (o_job),
      .i_pop        (i_pop),
      .o_empty      (empty),
      .o_count      (count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r <= '0;
    end else if (i_reserve && !i_settle) begin
      rsv_r <= rsv_r + 1'b1;
    end else if (i_settle && !i_reserve) begin
      rsv_r <= rsv_r - 1'b1;
    end
  end

  // The FIFO's count is registered and counts a push from the next cycle, like the reservation
  // it replaces: a settle with its push leaves the sum unchanged.
  assign taken    = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(rsv_r);
  assign o_credit = (taken < (COUNT_W + 1)'(SLOTS));
  assign o_busy   = !empty || (rsv_r != '0);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_slots;
    @(posedge i_clk) disable iff (!i_rst_n) taken <= (COUNT_W + 1)'(SLOTS);
  endproperty
  a_slots :
  assert property (p_slots)
  else $error("%m: %0d release jobs and reservations, %0d slots", taken, SLOTS);

  property p_reserve_credit;
    @(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_credit;
  endproperty
  a_reserve_credit :
  assert property (p_reserve_credit)
  else $error("%m: release credit taken without a free slot");

  property p_settle_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) i_settle |-> (rsv_r != '0);
  endproperty
  a_settle_reserved :
  assert property (p_settle_reserved)
  else $error("%m: release settled without a reservation");

  property p_push_settle;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> i_settle;
  endproperty
  a_push_settle :
  assert property (p_push_settle)
  else $error("%m: release job without its settle");

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !full;
  endproperty
  a_push_room :
  assert property (p_push_room)
  else $error("%m: release job queue overflow");

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid)
  else $error("%m: release job popped while none is held");
`endif

`ifdef ITA_FORMAL_REL_JOBS
  // One-expression forms of the properties above for the SymbiYosys proof
  // (dv/formal/ita_buffer_rel_jobs.sby). The pipeline's rules are assumptions there: reset in
  // the first cycle, a reserve only with the credit, a settle only of a reservation (f_rsv_r,
  // counted independently of the design), a push only with its settle, a pop only of a job.
  // Defined apart from FORMAL so that the FIFO's own proof assumptions (no push while full) do
  // not hide an overflow here.
  logic               f_started_r;
  logic [COUNT_W-1:0] f_rsv_r;

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
    if (!i_rst_n) begin
      f_rsv_r <= '0;
    end else begin
      f_rsv_r <= f_rsv_r + COUNT_W'(i_reserve) - COUNT_W'(i_settle);
    end
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_reserve || o_credit);
      assume (!i_settle || (f_rsv_r != '0));
      assume (!i_push_valid || i_settle);
      assume (!i_pop || o_valid);
      f_rsv_match : assert (rsv_r == f_rsv_r);
      f_slots : assert (taken <= (COUNT_W + 1)'(SLOTS));
      f_push_room : assert (!i_push_valid || !full);
      f_full_flag : assert (full == (count == COUNT_W'(SLOTS)));
      f_empty_flag : assert (empty == (count == '0));
      f_valid_count : assert (o_valid == (count != '0));
    end
  end
`endif

endmodule
