// ita_ingress_drop_merge: merges the ports' drop-event FIFOs into one statistics event stream
// (core clock). A round robin takes one drop record per cycle from the ports' FIFO heads and
// registers it as an ita_stat_evt_t with the port's index.
// Latency: one cycle from a record at a FIFO head to o_evt_idrop.
// Handshakes: FIFO heads valid/ready (o_drop_pop is the grant); o_evt_idrop is a pulse.
module ita_ingress_drop_merge
  import ita_pkg::*;
  import ita_ingress_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    // Core clock and its synchronized reset
    input logic i_clk,
    input logic i_rst_n,

    // Drop-event FIFO heads of the ports
    input  logic              [NA-1:0] i_drop_valid,
    input  ita_ingress_drop_t [NA-1:0] i_drop,
    output logic              [NA-1:0] o_drop_pop,

    // Statistics: a frame was dropped before the bus
    output ita_stat_evt_t o_evt_idrop
);

  localparam int unsigned IDX_W = (NA > 1) ? $clog2(NA) : 1;

  logic              [   NA-1:0] grant;
  logic                          grant_valid;
  logic              [IDX_W-1:0] grant_idx;
  logic                          grant_locked;
  ita_ingress_drop_t             drop_mux;
  ita_stat_evt_t                 evt_r;

  ita_rr_arbiter #(
      .N              (NA),
      .HOLD_FOR_PACKET(1'b0)
  ) u_rr_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_drop_valid),
      .o_grant      (grant),
      .o_grant_valid(grant_valid),
      .o_grant_idx  (grant_idx),
      .i_accept     (grant_valid),
      .i_last       (1'b1),
      .o_locked     (grant_locked)
  );

  assign o_drop_pop = grant;

  always_comb begin : p_drop_mux
    drop_mux = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      drop_mux = drop_mux | (i_drop[port] & {$bits(ita_ingress_drop_t) {grant[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= '0;
      if (grant_valid) begin
        evt_r.valid  <= 1'b1;
        evt_r.port   <= ita_port_t'(grant_idx);
        evt_r.reason <= drop_mux.reason;
        evt_r.bytes  <= drop_mux.bytes;
      end
    end
  end

  assign o_evt_idrop = evt_r;

  logic unused_locked;
  assign unused_locked = grant_locked;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // Every record leaving a FIFO becomes an event.
  property p_pop_is_event;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_drop_pop != '0) |=> o_evt_idrop.valid;
  endproperty
  a_pop_is_event : assert property (p_pop_is_event)
  else $error("%m: drop record popped without an event");

  property p_reason_set;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_evt_idrop.valid |-> (o_evt_idrop.reason != DROP_NONE);
  endproperty
  a_reason_set : assert property (p_reason_set)
  else $error("%m: drop event without a reason");
`endif
  // verilog_format: on

endmodule
