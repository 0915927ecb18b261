// ita_obs_sum_tree: pipelined sum of N unsigned values, one adder level per register stage.
// The inputs are sampled every cycle; o_sum is the sum of the inputs of LEVELS cycles
// earlier (LEVELS = ceil(log2(N)), 0 for N = 1: a plain wire). Every stage holds one add of
// W bits; the caller guarantees that no sum exceeds W bits (the occupancy sums it serves are
// bounded by the buffer size). The registers reset to zero, so the output is zero, never
// unknown, in the LEVELS cycles after reset.
// Handshakes: none (a free-running pipeline).
module ita_obs_sum_tree #(
    parameter  int unsigned N      = 8,
    parameter  int unsigned W      = 21,
    localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 0
) (
    input  logic                i_clk,    // core clock
    input  logic                i_rst_n,  // core reset, synchronous, active low
    input  logic [N-1:0][W-1:0] i_val,    // values of this cycle
    output logic [W-1:0]        o_sum     // sum of the values of LEVELS cycles earlier
);

  localparam int unsigned WIDTH_P2 = 1 << LEVELS;

  // Level l holds WIDTH_P2 >> l partial sums; the upper entries of a level are unused.
  logic [W-1:0] level[LEVELS+1][WIDTH_P2];

  for (genvar i = 0; i < WIDTH_P2; i++) begin : g_level0
    if (i < N) begin : g_in
      assign level[0][i] = i_val[i];
    end else begin : g_pad
      assign level[0][i] = '0;
    end
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_stage
    for (genvar i = 0; i < WIDTH_P2; i++) begin : g_node
      if (i < (WIDTH_P2 >> (l + 1))) begin : g_add
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            level[l+1][i] <= '0;
          end else begin
            level[l+1][i] <= level[l][2*i] + level[l][2*i+1];
          end
        end
      end else begin : g_unused
        assign level[l+1][i] = '0;
      end
    end
  end

  assign o_sum = level[LEVELS][0];

  if (N < 1 || W < 1) begin : g_check
    $error("%m: N (%0d) and W (%0d) must be at least 1", N, W);
  end

endmodule
