// ita_lpm_alloc: node allocation of one trie family, levels 1 and up (level 0 is the root and
// never allocated). Per level a count of nodes never handed out and a FIFO of nodes freed by
// the update sequencer's reclamation; a node is taken from the FIFO when it holds one, else
// from the count. The sequencer frees a node only after its drain (ita_lpm_update).
// o_free_count is each level's free nodes (never handed out plus freed), read by the table
// access's status READ.
// Latency: o_avail and o_node describe the node that i_take takes at this edge; a freed node
// can be taken from the cycle after its push plus the FIFO's latency.
// Handshakes: i_take only with o_avail; i_free_push at most once per node handed out.
module ita_lpm_alloc
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    parameter  bit          V6  = 1'b0,
    localparam int unsigned K   = lpm_levels(CFG, V6)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // allocation
    output logic [K-1:0]                 o_avail,      // a node of the level is free
    output logic [K-1:0][ LPM_PTR_W-1:0] o_node,       // the node i_take takes
    input  logic [K-1:0]                 i_take,
    // reclamation
    input  logic [K-1:0]                 i_free_push,
    input  logic [K-1:0][ LPM_PTR_W-1:0] i_free_node,
    // status
    output logic [K-1:0][LPM_FREE_W-1:0] o_free_count
);

  assign o_avail[0]      = 1'b0;
  assign o_node[0]       = '0;
  assign o_free_count[0] = '0;

  // Level 0 is never allocated or freed.
  logic unused_root;
  assign unused_root = ^{i_take[0], i_free_push[0], i_free_node[0]};

  for (genvar k = 1; k < K; k++) begin : g_alloc
    localparam int unsigned NODES = 1 << lpm_node_log2(CFG, V6, k);
    localparam int unsigned NL = lpm_node_log2(CFG, V6, k);

    logic [  NL:0] fresh_r;  // nodes never handed out: fresh_r up to NODES - 1
    logic          fifo_valid;
    logic [NL-1:0] fifo_data;
    logic          fifo_full;
    logic          fifo_almost_full;
    logic          fifo_empty;
    logic [  NL:0] fifo_count;
    logic          fresh_left;

    if (NL >= LPM_FREE_W) begin : g_check_free_w
      $error("%m: %0d nodes at level %0d exceed the free count's %0d bits", NODES, k, LPM_FREE_W);
    end

    assign fresh_left      = (32'(fresh_r) < NODES);
    assign o_free_count[k] = LPM_FREE_W'(NODES) - LPM_FREE_W'(fresh_r) + LPM_FREE_W'(fifo_count);
    assign o_avail[k]      = fifo_valid || fresh_left;
    assign o_node[k]       = fifo_valid ? LPM_PTR_W'(fifo_data) : LPM_PTR_W'(fresh_r[NL-1:0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_r <= '0;
      end else if (i_take[k] && !fifo_valid) begin
        fresh_r <= fresh_r + 1'b1;
      end
    end

    ita_fifo_sync #(
        .WIDTH(NL),
        .DEPTH(NODES)
    ) u_free (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (i_free_push[k]),
        .i_data       (i_free_node[k][NL-1:0]),
        .o_full       (fifo_full),
        .o_almost_full(fifo_almost_full),
        .o_valid      (fifo_valid),
        .o_data       (fifo_data),
        .i_pop        (i_take[k] && fifo_valid),
        .o_empty      (fifo_empty),
        .o_count      (fifo_count)
    );

    logic unused_fifo;
    assign unused_fifo = ^{fifo_full, fifo_almost_full, fifo_empty};
    if (NL < LPM_PTR_W) begin : g_unused_node_bits
      logic unused_node_bits;
      assign unused_node_bits = ^i_free_node[k][LPM_PTR_W-1:NL];
    end

`ifndef SYNTHESIS
    // A freed node is one that was handed out: the list never holds more than all nodes.
    property p_free_fits;
      @(posedge i_clk) disable iff (!i_rst_n) i_free_push[k] |-> !fifo_full;
    endproperty
    a_free_fits :
    assert property (p_free_fits)
    else $error("%m: node freed into a full free list");
`endif
  end

endmodule
