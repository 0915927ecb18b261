// ita_onehot_to_idx: index of the set bit of a one-hot vector (zero for a zero vector).
// An OR of the indices of the set bits: one OR level per index bit, no priority chain; the
// vector must be one-hot or zero (asserted by the users of their one-hot selects).
// Combinational; no latency, no handshake.
module ita_onehot_to_idx #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_onehot,  // one-hot or zero
    output logic [IDX_W-1:0] o_idx      // index of the set bit, zero when none
);

  if (N < 1) begin : g_check_n
    $error("%m: N must be at least 1");
  end

  always_comb begin
    o_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      o_idx = o_idx | (IDX_W'(i) & {IDX_W{i_onehot[i]}});
    end
  end

endmodule
