// ita_acl_prio: priority encoder of N request bits, the lowest set index wins.
// Built as a balanced tree of log2(N) levels: each node keeps the lower child when it has a
// request, else the upper one, and adds one index bit, so the depth grows with log2(N), not N.
// o_index is zero when no bit is set.
// Latency: combinational. Handshakes: none.
module ita_acl_prio #(
    parameter  int unsigned N   = 512,
    localparam int unsigned N_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [  N-1:0] i_req,
    output logic           o_any,
    output logic [N_W-1:0] o_index
);

  localparam int unsigned LEVELS = $clog2(N);

  if (N < 2 || (N & (N - 1)) != 0) begin : g_check_n
    $error("%m: N (%0d) must be a power of two of at least 2", N);
  end

  // Level l has N >> l nodes, each with a request flag and its index within its span.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [(N>>l)-1:0]          any;
    logic [(N>>l)-1:0][N_W-1:0] idx;
    if (l == 0) begin : g_leaf
      assign any = i_req;
      assign idx = '0;
    end else begin : g_node
      for (genvar n = 0; n < (N >> l); n++) begin : g_n
        assign any[n] = g_level[l-1].any[2*n] || g_level[l-1].any[2*n+1];
        assign idx[n] = g_level[l-1].any[2*n] ? g_level[l-1].idx[2*n]
                                              : (g_level[l-1].idx[2*n+1] | N_W'(1 << (l - 1)));
      end
    end
  end

  assign o_any   = g_level[LEVELS].any[0];
  assign o_index = o_any ? g_level[LEVELS].idx[0] : '0;

endmodule
