// ita_rr_arbiter: round-robin arbiter of N requesters with a one-hot grant.
// o_grant is combinational from i_req and the registered state; i_accept reports that the
// granted requester's beat was taken this cycle (it may depend on o_grant, not the reverse).
// Priority rotates: after an accepted grant (with HOLD_FOR_PACKET, after the accepted beat
// with i_last) the search starts at the requester after the one served, so a requester that
// keeps requesting waits for at most N-1 other grants (packets).
// Held grants: a grant offered and not accepted stays on the same requester in the next cycle
// while that requester still requests (a valid is never switched to another source before its
// ready). With HOLD_FOR_PACKET, a grant accepted with i_last = 0 is locked on that requester
// until its beat with i_last = 1 is accepted; while locked and the owner does not request, no
// one is granted.
// State for hierarchical schedulers: o_grant_idx (index of the grant, 0 when none), o_locked
// (this cycle's grant is held on the previous owner).
// Latency: none (grant in the request cycle); state updates at the clock edge.
module ita_rr_arbiter #(
    parameter  int unsigned N               = 4,
    parameter  bit          HOLD_FOR_PACKET = 1'b0,
    localparam int unsigned IDX_W           = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // requests and grant
    input  logic [    N-1:0] i_req,
    output logic [    N-1:0] o_grant,        // one-hot or zero
    output logic             o_grant_valid,  // some requester is granted
    output logic [IDX_W-1:0] o_grant_idx,
    // acceptance of the granted beat
    input  logic             i_accept,       // requires o_grant_valid
    input  logic             i_last,         // with i_accept: the beat ends a packet
    // state
    output logic             o_locked
);

  if (N < 1) begin : g_check_n
    $error("%m: N must be at least 1");
  end

  logic [    N-1:0] last_served_r;  // one-hot: requester served last (priority pointer)
  logic [    N-1:0] held_grant_r;  // one-hot: grant of the previous cycle
  logic             offer_hold_r;  // previous grant was offered and not accepted
  logic             packet_lock_r;  // inside a packet of held_grant_r
  logic [    N-1:0] rr_grant;
  logic             hold;
  logic             rotate;

  // ------------------------------------------------------------------------------------------
  // Grant
  // ------------------------------------------------------------------------------------------

  // Requesters above the last one served come first; if none requests, the lowest index wins.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IDX_W-1:0] rr_idx;  // the index is taken from the grant, held or picked
  /* verilator lint_on UNUSEDSIGNAL */

  ita_rr_pick #(
      .N(N)
  ) u_pick (
      .i_req (i_req),
      .i_last(last_served_r),
      .o_pick(rr_grant),
      .o_idx (rr_idx)
  );

  // An offer is held only while its requester still requests; a packet lock holds even when
  // the owner pauses.
  assign hold          = packet_lock_r || (offer_hold_r && ((held_grant_r & i_req) != '0));
  assign o_grant       = hold ? (held_grant_r & i_req) : rr_grant;
  assign o_grant_valid = (o_grant != '0);
  assign o_locked      = hold;

  ita_onehot_to_idx #(
      .N(N)
  ) u_grant_idx (
      .i_onehot(o_grant),
      .o_idx   (o_grant_idx)
  );

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------

  assign rotate = i_accept && (!HOLD_FOR_PACKET || i_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_served_r <= N'(1) << (N - 1);
      held_grant_r  <= '0;
      offer_hold_r  <= 1'b0;
    end else begin
      if (rotate) begin
        last_served_r <= o_grant;
      end
      if (o_grant_valid) begin
        held_grant_r <= o_grant;
      end
      offer_hold_r <= o_grant_valid && !i_accept;
    end
  end

  if (HOLD_FOR_PACKET) begin : g_packet_lock
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        packet_lock_r <= 1'b0;
      end else if (i_accept) begin
        packet_lock_r <= !i_last;
      end
    end
  end else begin : g_no_packet_lock
    assign packet_lock_r = 1'b0;
    logic unused_last;
    assign unused_last = i_last;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_grant_onehot0;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_grant
    );
  endproperty
  a_grant_onehot0 :
  assert property (p_grant_onehot0)
  else $error("%m: grant %b is not one-hot", o_grant);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0;
  endproperty
  a_grant_requested :
  assert property (p_grant_requested)
  else $error("%m: grant %b to a requester that does not request (%b)", o_grant, i_req);

  property p_accept_granted;
    @(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_grant_valid;
  endproperty
  a_accept_granted :
  assert property (p_accept_granted)
  else $error("%m: accept without a grant");

  // An unaccepted grant stays on its requester while it still requests.
  property p_offer_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && !i_accept |=> ((i_req & held_grant_r) == '0) || (o_grant == held_grant_r);
  endproperty
  a_offer_held :
  assert property (p_offer_held)
  else $error("%m: unaccepted grant moved to another requester");

  // Inside a packet only its owner may be granted.
  if (HOLD_FOR_PACKET) begin : g_packet_assert
    property p_packet_held;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_accept && !i_last |=> (o_grant & ~held_grant_r) == '0;
    endproperty
    a_packet_held :
    assert property (p_packet_held)
    else $error("%m: grant left a packet before its last beat");
  end

  // Fairness: a requester that requests without a break sees at most N - 1 packets granted to
  // others before its own (waited_r counts them, from the ports: a packet ends with an accepted
  // beat, with i_last when HOLD_FOR_PACKET).
  logic sva_packet_end;

  assign sva_packet_end = i_accept && (!HOLD_FOR_PACKET || i_last);

  for (genvar i = 0; i < N; i++) begin : g_fair_check
    int unsigned waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[i] || (sva_packet_end && o_grant[i])) begin
        waited_r <= 0;
      end else if (sva_packet_end) begin
        waited_r <= waited_r + 1;
      end
    end

    property p_fair_bound;
      @(posedge i_clk) disable iff (!i_rst_n) waited_r <= N - 1;
    endproperty
    a_fair_bound :
    assert property (p_fair_bound)
    else $error("%m: requester %0d passed over %0d times", i, waited_r);
  end

  property p_state_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot(
        last_served_r
    ) && $onehot0(
        held_grant_r
    );
  endproperty
  a_state_onehot :
  assert property (p_state_onehot)
  else $error("%m: arbiter state is not one-hot");
`endif

`ifdef FORMAL
  // One-expression forms for the SymbiYosys proof; f_* registers record history. The input
  // rules are assumptions there: reset in the first cycle, accept only with a grant.
  logic             f_started_r;
  logic             f_past_valid_r;
  logic [    N-1:0] f_prev_grant_r;
  logic             f_prev_offer_r;
  logic             f_in_packet_r;
  logic [IDX_W-1:0] f_ptr_idx;
  logic             f_hold_state;

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_accept || o_grant_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_past_valid_r <= 1'b0;
      f_prev_grant_r <= '0;
      f_prev_offer_r <= 1'b0;
      f_in_packet_r  <= 1'b0;
    end else begin
      f_past_valid_r <= 1'b1;
      f_prev_grant_r <= o_grant_valid ? o_grant : f_prev_grant_r;
      f_prev_offer_r <= o_grant_valid && !i_accept;
      if (i_accept) begin
        f_in_packet_r <= HOLD_FOR_PACKET && !i_last;
      end
    end
  end

  // Fairness: f_wait_r[i] counts the packets granted to others while requester i requests
  // without a break; the bound is N - 1. f_dist is the circular distance from the priority
  // pointer to i (N when i was served last); the pointer only moves towards a requesting i,
  // except for a grant held from before i requested (f_hold_state on a requester beyond i),
  // during which i has not waited yet. These two relations make the bound inductive.
  logic [IDX_W-1:0] f_held_idx;

  ita_onehot_to_idx #(
      .N(N)
  ) u_f_ptr_idx (
      .i_onehot(last_served_r),
      .o_idx   (f_ptr_idx)
  );

  ita_onehot_to_idx #(
      .N(N)
  ) u_f_held_idx (
      .i_onehot(held_grant_r),
      .o_idx   (f_held_idx)
  );

  assign f_hold_state = offer_hold_r || packet_lock_r;

  function automatic int unsigned f_dist(int unsigned from, int unsigned to);
    return (to > from) ? (to - from) : (to + N - from);
  endfunction

  logic f_packet_end;

  assign f_packet_end = i_accept && (!HOLD_FOR_PACKET || i_last);

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [IDX_W:0] f_wait_r;
    logic           f_hold_beyond;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[i] || (f_packet_end && o_grant[i])) begin
        f_wait_r <= '0;
      end else if (f_packet_end) begin
        f_wait_r <= f_wait_r + 1'b1;
      end
    end

    assign f_hold_beyond = f_hold_state && (f_dist(
        32'(f_ptr_idx), 32'(f_held_idx)
    ) > f_dist(
        32'(f_ptr_idx), i
    ));

    always_comb begin
      if (i_rst_n) begin
        f_fair_bound : assert (32'(f_wait_r) <= N - 1);
        f_fair_pointer : assert (f_hold_beyond || (32'(f_wait_r) + f_dist(32'(f_ptr_idx), i) <= N));
        f_fair_held : assert (!f_hold_beyond || (f_wait_r == '0));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_grant_onehot0 : assert ((o_grant & (o_grant - 1'b1)) == '0);
      f_grant_requested : assert ((o_grant & ~i_req) == '0);
      f_state_onehot :
      assert ((last_served_r != '0) && ((last_served_r & (last_served_r - 1'b1)) == '0));
      f_held_onehot : assert ((held_grant_r & (held_grant_r - 1'b1)) == '0);
      f_hold_owner : assert (!f_hold_state || (held_grant_r != '0));
      if (f_past_valid_r) begin
        f_offer_held :
        assert (!f_prev_offer_r || ((i_req & f_prev_grant_r) == '0) || (o_grant == f_prev_grant_r));
        f_packet_held : assert (!f_in_packet_r || ((o_grant & ~f_prev_grant_r) == '0));
        f_state_match : assert (held_grant_r == f_prev_grant_r);
        f_offer_match : assert (offer_hold_r == f_prev_offer_r);
        f_packet_match : assert (packet_lock_r == f_in_packet_r);
      end
    end
  end
`endif

endmodule
