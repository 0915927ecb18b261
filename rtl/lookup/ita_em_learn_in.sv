// ita_em_learn_in: learn input of the exact-match engine. Takes every learn pulse from the
// action resolver into an input register and, in the next cycle: discards it when a live slot
// of the duplicate filter (EM_FILTER_SLOTS recent {key, port}) holds the same learn; else
// pushes it into the learn queue (ita_fifo_sync, EM_LEARN_DEPTH) and writes it into the next
// filter slot (round robin) with a full life; a learn that finds the queue full is lost. Every
// EM_FILTER_TICK cycles each slot's life counts down; a slot at life 0 matches nothing, so a
// learn lost later in the sequencer is asked again by the station's next frame.
// Latency: the decision one cycle after the pulse (o_evt_* pulses then); a queued learn is at
// the head of an empty queue, and o_learn_lost (registered) pulses, two cycles after it.
// Handshakes: i_learn_valid pulse, never refused (o_evt_filtered / o_evt_lost pulses tell
// what became of a learn that was not queued); o_lq_valid/i_lq_pop first-word-fall-through.
module ita_em_learn_in
  import ita_pkg::*;
  import ita_em_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // learn requests from the action resolver (registered there)
    input  logic           i_learn_valid,
    input  ita_learn_req_t i_learn,
    // queue head to the control sequencer
    output logic           o_lq_valid,
    output ita_learn_req_t o_lq_head,
    input  logic           i_lq_pop,
    // events (pulses)
    output logic           o_evt_filtered,  // a learn equal to a live filter slot
    output logic           o_evt_lost,      // a learn lost at the full queue
    output logic           o_learn_lost     // o_evt_lost registered
);

  localparam int unsigned SLOT_W = $clog2(EM_FILTER_SLOTS);
  localparam int unsigned COUNT_W = $clog2(EM_LEARN_DEPTH + 1);

  if (EM_FILTER_SLOTS < 2 || (1 << SLOT_W) != EM_FILTER_SLOTS) begin : g_check_slots
    $error("%m: EM_FILTER_SLOTS (%0d) must be a power of two of at least 2", EM_FILTER_SLOTS);
  end

  // ------------------------------------------------------------------------------------------
  // Input register
  // ------------------------------------------------------------------------------------------

  // No path runs from the learn port through the filter's compares: the learn is decided in
  // the cycle after its pulse. Every learn queued before it has its slot written by then (a
  // slot is written at the end of its learn's decision cycle), so no duplicate slips past.
  logic           in_valid_r;
  ita_learn_req_t in_learn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_learn_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_learn_valid) in_learn_r <= i_learn;
  end

  // ------------------------------------------------------------------------------------------
  // Duplicate filter
  // ------------------------------------------------------------------------------------------

  ita_learn_req_t [ EM_FILTER_SLOTS-1:0]                       slot_req_r;
  logic           [ EM_FILTER_SLOTS-1:0][EM_FILTER_LIFE_W-1:0] slot_life_r;
  logic           [          SLOT_W-1:0]                       slot_next_r;
  logic           [EM_FILTER_TICK_W-1:0]                       tick_count_r;
  logic                                                        tick;
  logic           [ EM_FILTER_SLOTS-1:0]                       slot_match;
  logic                                                        duplicate;
  logic                                                        queue_full;
  logic                                                        push;

  // Both operands are registers: the input register and the slots.
  always_comb begin
    for (int unsigned slot = 0; slot < EM_FILTER_SLOTS; slot++) begin
      slot_match[slot] = (slot_life_r[slot] != '0) && (slot_req_r[slot] == in_learn_r);
    end
  end

  assign duplicate      = |slot_match;
  assign push           = in_valid_r && !duplicate && !queue_full;
  assign o_evt_filtered = in_valid_r && duplicate;
  assign o_evt_lost     = in_valid_r && !duplicate && queue_full;
  assign tick           = (tick_count_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      slot_next_r  <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
      if (push) slot_next_r <= slot_next_r + 1'b1;
    end
  end

  // A slot written in a tick cycle starts with the full life.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_life_r <= '0;
    end else begin
      for (int unsigned slot = 0; slot < EM_FILTER_SLOTS; slot++) begin
        if (push && (slot_next_r == SLOT_W'(slot))) begin
          slot_life_r[slot] <= '1;
        end else if (tick && (slot_life_r[slot] != '0)) begin
          slot_life_r[slot] <= slot_life_r[slot] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < EM_FILTER_SLOTS; slot++) begin
      if (push && (slot_next_r == SLOT_W'(slot))) slot_req_r[slot] <= in_learn_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Learn queue
  // ------------------------------------------------------------------------------------------

  logic               queue_almost_full;  // unused: a full queue loses the learn
  logic               queue_empty;  // unused: the sequencer reads o_valid
  logic [COUNT_W-1:0] queue_count;  // assertions only

  ita_fifo_sync #(
      .WIDTH($bits(ita_learn_req_t)),
      .DEPTH(EM_LEARN_DEPTH)
  ) u_learn_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_data       (in_learn_r),
      .o_full       (queue_full),
      .o_almost_full(queue_almost_full),
      .o_valid      (o_lq_valid),
      .o_data       (o_lq_head),
      .i_pop        (i_lq_pop),
      .o_empty      (queue_empty),
      .o_count      (queue_count)
  );

  logic unused_queue_status;
  assign unused_queue_status = queue_almost_full ^ queue_empty ^ (^queue_count);

  // ------------------------------------------------------------------------------------------
  // Loss pulse to the control unit
  // ------------------------------------------------------------------------------------------

  // Registered, so that the interrupt's set path leaves this unit from a register; it pulses
  // in the cycle in which LEARN_LOST_QUEUE shows the loss.
  logic learn_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learn_lost_r <= 1'b0;
    end else begin
      learn_lost_r <= o_evt_lost;
    end
  end

  assign o_learn_lost = learn_lost_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_one_outcome;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> $onehot(
        {push, o_evt_filtered, o_evt_lost}
    );
  endproperty
  a_one_outcome :
  assert property (p_one_outcome)
  else $error("%m: a learn was not queued, filtered or lost exactly once");

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_lq_pop |-> o_lq_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid)
  else $error("%m: learn queue popped while empty");

  property p_no_push_full;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> (32'(queue_count) < EM_LEARN_DEPTH);
  endproperty
  a_no_push_full :
  assert property (p_no_push_full)
  else $error("%m: learn pushed into a full queue");
`endif

endmodule
