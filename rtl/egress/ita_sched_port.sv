// ita_sched_port: queue level of one egress port: strict-priority and DWRR groups.
// SP group: the highest eligible queue (backlogged, queue shaper passing). DWRR group: round
// robin over the queues that are eligible and have a non-negative deficit, with the group
// shaper passing; its pointer moves past a queue when the port's grant takes it. The DWRR
// choice wins when no eligible SP queue sits at or above the group's level. Deficits: a
// charge subtracts the frame's DWRR length; when the port is not held and no DWRR candidate
// has a non-negative deficit, every backlogged DWRR queue with a negative deficit gains its
// quantum (replenish); an empty queue with no charge in flight loses a positive deficit, so a
// queue emptied by its last frame ends at min(deficit - charge, 0); SP queues hold 0.
// Latency: o_req is combinational from the inputs and the registered deficits; o_choice and
// o_choice_dwrr are registered, the choice of the last cycle with o_req. i_granted is the
// port's grant register (granted in the cycle before, the port held now): the DWRR pointer
// moves at the end of that cycle, from the registered pick. Handshakes: none.
module ita_sched_port
  import ita_sched_pkg::*;
#(
    parameter  int unsigned QPP   = 8,
    localparam int unsigned SEL_W = (QPP > 1) ? $clog2(QPP) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    // queue state
    input logic [QPP-1:0] i_backlogged,  // queue holds a packet
    input logic [QPP-1:0] i_q_ok,  // queue shaper passes
    input logic i_group_ok,  // DWRR group shaper
    input logic i_port_ok,  // port may be granted
    input logic i_hold,  // charge in flight
    // configuration
    input ita_queue_sched_cfg_t [QPP-1:0] i_qcfg,
    input logic [LEVEL_W-1:0] i_level,
    input logic [ita_pkg::SCHED_QSHIFT_W-1:0] i_quantum_shift,
    // charge of a DWRR queue of this port (pulse, one-hot), negated DWRR length
    input logic [QPP-1:0] i_charge,
    input logic signed [CHARGE_W:0] i_neg_len,
    // request (combinational), registered choice; the port's grant register
    output logic o_req,
    output logic [SEL_W-1:0] o_choice,
    output logic o_choice_dwrr,
    input logic i_granted,
    // state for the table read
    output logic [QPP-1:0][DEFICIT_W-1:0] o_deficit
);

  logic [  QPP-1:0]                is_dwrr;
  logic [  QPP-1:0]                sp_ok;
  logic [  QPP-1:0]                dwrr_cand;
  logic [  QPP-1:0]                dwrr_ok;
  logic [  QPP-1:0]                def_neg;  // deficit < 0
  logic [  QPP-1:0]                at_or_above_level_r;
  logic [  QPP-1:0][QUANTUM_W-1:0] quantum_r;
  logic [  QPP-1:0][DEFICIT_W-1:0] deficit_r;  // signed bytes each
  logic [SEL_W-1:0]                sp_sel;
  logic                            sp_any;
  logic                            dwrr_any;
  logic                            dwrr_win;
  logic [  QPP-1:0]                dwrr_last_r;  // one-hot: DWRR queue served last
  logic [  QPP-1:0]                dwrr_pick;  // one-hot round-robin pick, zero when none
  logic [SEL_W-1:0]                dwrr_sel;
  logic [  QPP-1:0]                dwrr_pick_r;
  logic [SEL_W-1:0]                choice_r;
  logic                            choice_dwrr_r;
  logic                            replenish;
  logic [  QPP-1:0]                pend_r;  // DWRR queue with a charge in flight
  logic [  QPP-1:0]                pend;  // ... including the grant register's queue

  // ------------------------------------------------------------------------------------------
  // Eligible sets
  // ------------------------------------------------------------------------------------------

  for (genvar q = 0; q < QPP; q++) begin : g_sets
    assign is_dwrr[q]   = i_qcfg[q].dwrr;
    assign def_neg[q]   = deficit_r[q][DEFICIT_W-1];
    assign sp_ok[q]     = i_backlogged[q] && i_q_ok[q] && !is_dwrr[q];
    assign dwrr_cand[q] = i_backlogged[q] && i_q_ok[q] && is_dwrr[q];
    assign dwrr_ok[q]   = dwrr_cand[q] && !def_neg[q] && i_group_ok;
  end

  // Quanta and the level mask are registered from quasi-static configuration (the mask
  // steers the DWRR arbiter's state, so it is reset).
  always_ff @(posedge i_clk) begin
    for (int unsigned q = 0; q < QPP; q++) begin
      quantum_r[q] <= QUANTUM_W'((i_qcfg[q].weight == '0) ? WEIGHT_W'(1) : i_qcfg[q].weight)
                    << i_quantum_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_or_above_level_r <= '1;
    end else begin
      for (int unsigned q = 0; q < QPP; q++) begin
        at_or_above_level_r[q] <= (q >= 32'(i_level));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Strict priority: highest eligible SP queue
  // ------------------------------------------------------------------------------------------

  always_comb begin
    sp_sel = '0;
    for (int unsigned q = 0; q < QPP; q++) begin
      if (sp_ok[q]) sp_sel = SEL_W'(q);
    end
  end

  assign sp_any = (sp_ok != '0);

  // ------------------------------------------------------------------------------------------
  // DWRR group: round robin over the queues with a non-negative deficit, then placement
  // ------------------------------------------------------------------------------------------

  // Round robin: the eligible queues after the one served last come first; if none of them
  // is eligible, the lowest eligible queue.
  ita_rr_pick #(
      .N(QPP)
  ) u_dwrr_pick (
      .i_req (dwrr_ok),
      .i_last(dwrr_last_r),
      .o_pick(dwrr_pick),
      .o_idx (dwrr_sel)
  );

  // The port request takes the OR of the DWRR requests, in parallel with the round robin, so
  // the port round robin does not wait for it.
  assign dwrr_any = (dwrr_ok != '0);
  assign dwrr_win = dwrr_any && ((sp_ok & at_or_above_level_r) == '0);
  assign o_req    = i_port_ok && (sp_any || dwrr_any);

  // The choice is registered in every cycle in which the port requests, so in the cycle after
  // a grant it is the granted choice. Timing: the round-robin pointer moves from these
  // registers and the port's grant register, one cycle after the decision, so no path runs
  // through the port round robin into it; the port is held in that cycle (at least
  // DEQ_MIN_GAP cycles from its grant), so its next decision sees the moved pointer.
  always_ff @(posedge i_clk) begin
    if (o_req) begin
      choice_r <= dwrr_win ? dwrr_sel : sp_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_dwrr_r <= 1'b0;
      dwrr_pick_r   <= '0;
    end else if (o_req) begin
      choice_dwrr_r <= dwrr_win;
      dwrr_pick_r   <= dwrr_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwrr_last_r <= QPP'(1) << (QPP - 1);
    end else if (i_granted && choice_dwrr_r) begin
      dwrr_last_r <= dwrr_pick_r;
    end
  end

  assign o_choice      = choice_r;
  assign o_choice_dwrr = choice_dwrr_r;

  // ------------------------------------------------------------------------------------------
  // Deficits
  // ------------------------------------------------------------------------------------------

  // Candidates exist and all of them are in debt; a held port waits for its charge first.
  assign replenish     = !i_hold && (dwrr_cand != '0) && ((dwrr_cand & ~def_neg) == '0);

  // The queue of the port's grant register has its charge in flight until the charge is
  // written; the queue manager may take its last frame in that interval, so the reset on empty
  // waits (a reset before the charge would end the queue at minus the charge).
  // The port's hold covers the interval, so a dequeue that ends without a charge clears it.
  assign pend          = i_hold ? (pend_r | ((i_granted && choice_dwrr_r) ? dwrr_pick_r : '0)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend & ~i_charge;
    end
  end

  for (genvar q = 0; q < QPP; q++) begin : g_deficit
    logic signed [DEFICIT_W-1:0] operand;
    logic                        add;
    logic                        grow;
    logic                        clear;

    assign grow    = replenish && i_backlogged[q] && def_neg[q];
    assign add     = i_charge[q] || grow;
    assign clear   = !is_dwrr[q] || (!i_backlogged[q] && !def_neg[q] && !pend[q]);
    assign operand = i_charge[q] ? DEFICIT_W'(i_neg_len) : $signed(DEFICIT_W'(quantum_r[q]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        deficit_r[q] <= '0;
      end else if (add && is_dwrr[q]) begin
        deficit_r[q] <= $signed(deficit_r[q]) + operand;
      end else if (clear) begin
        deficit_r[q] <= '0;
      end
    end

    assign o_deficit[q] = deficit_r[q];
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar q = 0; q < QPP; q++) begin : g_check
    // The deficit bound: at least one charged frame below zero, below the largest quantum.
    property p_deficit_bound;
      @(posedge i_clk) disable iff (!i_rst_n) ($signed(
          32'($signed(deficit_r[q]))
      ) >= -$signed(
          32'(CHARGE_MAX)
      )) && ($signed(
          32'($signed(deficit_r[q]))
      ) < $signed(
          32'(QUANTUM_MAX)
      ));
    endproperty
    a_deficit_bound :
    assert property (p_deficit_bound)
    else $error("%m: queue %0d deficit %0d outside the bound", q, $signed(deficit_r[q]));

    property p_replenish_negative;
      @(posedge i_clk) disable iff (!i_rst_n) replenish && i_backlogged[q] && is_dwrr[q]
          && !def_neg[q] |=> deficit_r[q] == $past(
          deficit_r[q]
      );
    endproperty
    a_replenish_negative :
    assert property (p_replenish_negative)
    else $error("%m: replenish raised the non-negative deficit of queue %0d", q);

    // No replenish while a charge is in flight for the port.
    property p_charge_held;
      @(posedge i_clk) disable iff (!i_rst_n) i_charge[q] |-> !replenish && i_hold;
    endproperty
    a_charge_held :
    assert property (p_charge_held)
    else $error("%m: charge of queue %0d while the port is not held", q);
  end

  // At most one charge in flight per port, and a charge lands only on the queue in flight.
  property p_pend_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pend
    ) && ((i_charge & is_dwrr & ~pend) == '0);
  endproperty
  a_pend_onehot :
  assert property (p_pend_onehot)
  else $error("%m: charges in flight %b, charge %b", pend, i_charge);

  // Every choice offered (and so every one granted) is checked in its decision cycle.
  property p_dwrr_grant_nonneg;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_req && dwrr_win |-> dwrr_ok[dwrr_sel] && !def_neg[dwrr_sel] && i_backlogged[dwrr_sel];
  endproperty
  a_dwrr_grant_nonneg :
  assert property (p_dwrr_grant_nonneg)
  else $error("%m: DWRR grant of queue %0d with a negative deficit", dwrr_sel);

  // Strict priority: an SP grant is the highest eligible SP queue, and no DWRR choice exists
  // or it sits below the level of that queue.
  property p_strict_priority;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_req && !dwrr_win |-> sp_ok[sp_sel] && ((sp_ok >> sp_sel) == QPP'(1))
        && (!dwrr_any || at_or_above_level_r[sp_sel]);
  endproperty
  a_strict_priority :
  assert property (p_strict_priority)
  else $error("%m: SP grant of queue %0d breaks the priority order", sp_sel);

  property p_granted_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_granted |-> $past(
        o_req
    ) && !o_req;
  endproperty
  a_granted_requested :
  assert property (p_granted_requested)
  else $error("%m: port granted without a request, or requesting in the cycle after");

  property p_dwrr_pick;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        dwrr_pick
    ) && ((dwrr_pick != '0) == dwrr_any) && ((dwrr_pick & ~dwrr_ok) == '0) && $onehot(
        dwrr_last_r
    );
  endproperty
  a_dwrr_pick :
  assert property (p_dwrr_pick)
  else $error("%m: DWRR pick %b for eligible %b, pointer %b", dwrr_pick, dwrr_ok, dwrr_last_r);
`endif

endmodule
