// ita_lpm: prefix-match engine. Two route tables, IPv4 and IPv6 (ita_lpm_trie each, with its
// own update sequencer), one lookup per core cycle of either family, and the table access of
// TBL_ROUTE_V4 and TBL_ROUTE_V6. Both tries see every request; only the one of the request's
// family walks it. Their pipelines have the same length, so the response is a register fed by
// a multiplexer of the two tries' last stages.
// Latency: o_rsp_valid exactly LATENCY = lpm_latency(CFG) cycles after i_lkp_valid (31 at
// Edge-switch, 19 at Lab-min). Lookups miss until o_ready (the clear sweep after reset).
// Handshakes: lookups valid only, one per cycle, never stalled; table access pulses, one
// access outstanding, every response with the request's tag.
module ita_lpm
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter  ita_cfg_t    CFG     = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned LATENCY = lpm_latency(CFG)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // lookups from the action resolver
    input  logic               i_lkp_valid,
    input  ita_lpm_req_t       i_lkp,
    output logic               o_rsp_valid,
    output ita_lpm_rsp_t       o_rsp,
    // table access
    input  ita_tbl_req_t       i_tbl_req,
    output ita_tbl_rsp_t       o_tbl_rsp,
    // [0] IPv4, [1] IPv6 table ready after the clear sweep
    output logic         [1:0] o_ready
);

  if (!lpm_cfg_legal(CFG)) begin : g_check_cfg
    $error(
        "%m: %0d IPv4 and %0d IPv6 prefixes exceed the level plans",
        CFG.ipv4_prefixes,
        CFG.ipv6_prefixes
    );
  end

  logic         v4_rsp_valid;
  logic         v6_rsp_valid;
  ita_lpm_rsp_t v4_rsp;
  ita_lpm_rsp_t v6_rsp;
  ita_tbl_rsp_t v4_tbl_rsp;
  ita_tbl_rsp_t v6_tbl_rsp;

  ita_lpm_trie #(
      .CFG(CFG),
      .V6 (1'b0)
  ) u_v4 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lkp_valid(i_lkp_valid && !i_lkp.ipv6),
      .i_lkp_key  (i_lkp.key),
      .o_rsp_valid(v4_rsp_valid),
      .o_rsp      (v4_rsp),
      .i_tbl_req  (i_tbl_req),
      .o_tbl_rsp  (v4_tbl_rsp),
      .o_ready    (o_ready[0])
  );

  ita_lpm_trie #(
      .CFG(CFG),
      .V6 (1'b1)
  ) u_v6 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lkp_valid(i_lkp_valid && i_lkp.ipv6),
      .i_lkp_key  (i_lkp.key),
      .o_rsp_valid(v6_rsp_valid),
      .o_rsp      (v6_rsp),
      .i_tbl_req  (i_tbl_req),
      .o_tbl_rsp  (v6_tbl_rsp),
      .o_ready    (o_ready[1])
  );

  // Output register: one family's response per cycle.
  logic         rsp_valid_r;
  ita_lpm_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= v4_rsp_valid || v6_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v4_rsp_valid || v6_rsp_valid) begin
      rsp_r <= v6_rsp_valid ? v6_rsp : v4_rsp;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;
  // Each trie answers only its own table, so at most one response is valid.
  assign o_tbl_rsp   = v6_tbl_rsp.valid ? v6_tbl_rsp : v4_tbl_rsp;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_one_family;
    @(posedge i_clk) disable iff (!i_rst_n) !(v4_rsp_valid && v6_rsp_valid);
  endproperty
  a_one_family :
  assert property (p_one_family)
  else $error("%m: both families answered in one cycle");

  property p_one_table_rsp;
    @(posedge i_clk) disable iff (!i_rst_n) !(v4_tbl_rsp.valid && v6_tbl_rsp.valid);
  endproperty
  a_one_table_rsp :
  assert property (p_one_table_rsp)
  else $error("%m: both route tables answered in one cycle");

  // Fixed latency: a response exactly LATENCY cycles after its request.
  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_lkp_valid |-> ##LATENCY o_rsp_valid;
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("%m: response not LATENCY cycles after its request");
`endif

endmodule
