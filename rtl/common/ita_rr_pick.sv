// ita_rr_pick: round-robin pick of one requester among N from the one served last.
// The pick is the lowest request above the requester served last (i_last, one-hot), else the
// lowest request; with i_last zero it is the lowest request (a fixed-priority pick). Gives the
// pick one-hot and its index. The caller holds i_last and decides when the pointer moves.
// Combinational; no latency, no handshake.
module ita_rr_pick #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_req,   // requesters
    input  logic [    N-1:0] i_last,  // one-hot or zero: the requester served last
    output logic [    N-1:0] o_pick,  // one-hot or zero: the requester picked
    output logic [IDX_W-1:0] o_idx    // index of o_pick, zero when none
);

  if (N < 1) begin : g_check_n
    $error("%m: N must be at least 1");
  end

  // Lowest set bit of a vector, as a one-hot vector.
  function automatic logic [N-1:0] lowest_set(logic [N-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  logic [N-1:0] after_last;  // requesters above the one served last
  logic [N-1:0] req_after;

  always_comb begin
    after_last = '0;
    for (int unsigned i = 1; i < N; i++) begin
      after_last[i] = after_last[i-1] | i_last[i-1];
    end
  end

  assign req_after = i_req & after_last;
  assign o_pick    = (req_after != '0) ? lowest_set(req_after) : lowest_set(i_req);

  ita_onehot_to_idx #(
      .N(N)
  ) u_idx (
      .i_onehot(o_pick),
      .o_idx   (o_idx)
  );

endmodule
