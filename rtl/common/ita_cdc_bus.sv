// ita_cdc_bus: clock-domain crossing of a WIDTH-bit value as a held bus with a toggle handshake.
// Source side: when the previous transfer has been captured (o_src_idle) and i_src_send is
// high, i_src_data is loaded into the hold register and the request toggle flips; the hold
// register then stays unchanged until the destination has captured it. Destination side: the
// request toggle crosses through ita_sync_2ff; when it differs from the acknowledge toggle the
// hold register has been stable for at least two destination-clock edges, so the whole bus is
// taken at once: o_dst_capture is high for that cycle with the value on o_dst_held, o_dst_data
// takes it at the clock edge (reset 0), and the acknowledge toggle flips and crosses back
// through ita_sync_2ff. A transfer takes about three destination and three source cycles.
// Resets: each side has its own reset input (both already combined by the user, so that
// either side's reset input resets both); the hold register has no reset: a transfer in
// flight when the source side resets may still be captured before the destination's own reset
// arrives and then sees the value it was started with; after reset the toggles agree.
// Constraint: the hold register into the destination side is a max-delay path of one
// destination-clock period.
// Latency: source load to o_dst_capture 2 to 3 destination cycles. Handshakes: i_src_send is
// sampled only while o_src_idle; o_dst_capture is a pulse.
module ita_cdc_bus #(
    parameter int unsigned WIDTH = 8
) (
    // source side
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,    // source-side reset (synchronous, active low)
    input  logic             i_src_send,     // load i_src_data when idle
    input  logic [WIDTH-1:0] i_src_data,
    output logic             o_src_idle,     // the last loaded value has been captured
    output logic [WIDTH-1:0] o_src_hold,     // the value loaded last
    // destination side
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,    // destination-side reset (synchronous, active low)
    output logic             o_dst_capture,  // pulse: o_dst_held is stable and taken now
    output logic [WIDTH-1:0] o_dst_held,     // the hold register (valid with o_dst_capture)
    output logic [WIDTH-1:0] o_dst_data      // the last captured value, reset 0
);

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  logic             req_r;  // source: toggles when the hold register takes a new value
  logic             ack_src;  // destination's acknowledge toggle, synchronized
  logic [WIDTH-1:0] hold_r;
  logic             start;
  logic             req_dst;  // request toggle, synchronized
  logic             ack_r;  // destination: acknowledge toggle
  logic [WIDTH-1:0] data_r;

  // ------------------------------------------------------------------------------------------
  // Source side
  // ------------------------------------------------------------------------------------------

  assign o_src_idle = (ack_src == req_r);
  assign start      = i_src_rst_n && o_src_idle && i_src_send;

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      req_r <= 1'b0;
    end else if (start) begin
      req_r <= !req_r;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (start) begin
      hold_r <= i_src_data;
    end
  end

  assign o_src_hold = hold_r;

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_data (ack_r),
      .o_data (ack_src)
  );

  // ------------------------------------------------------------------------------------------
  // Destination side
  // ------------------------------------------------------------------------------------------

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_data (req_r),
      .o_data (req_dst)
  );

  assign o_dst_capture = i_dst_rst_n && (req_dst != ack_r);
  assign o_dst_held    = hold_r;

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      ack_r  <= 1'b0;
      data_r <= '0;
    end else if (o_dst_capture) begin
      ack_r  <= req_dst;
      data_r <= hold_r;
    end
  end

  assign o_dst_data = data_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The hold register changes only at a load, and a load only when the last value was taken.
  property p_hold_stable;
    @(posedge i_src_clk) disable iff (!i_src_rst_n) !start |=> (hold_r == $past(
        hold_r
    ));
  endproperty
  a_hold_stable :
  assert property (p_hold_stable)
  else $error("%m: hold register changed during a transfer");

  property p_start_idle;
    @(posedge i_src_clk) disable iff (!i_src_rst_n) start |-> o_src_idle;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("%m: transfer started while the last one was in flight");

  // One capture per transfer: the acknowledge follows the request at once.
  property p_capture_once;
    @(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_capture |=> !o_dst_capture;
  endproperty
  a_capture_once :
  assert property (p_capture_once)
  else $error("%m: two captures in a row");

  property p_capture_value;
    @(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_capture |=> (o_dst_data == $past(
        hold_r
    ));
  endproperty
  a_capture_value :
  assert property (p_capture_value)
  else $error("%m: captured value differs from the hold register");
`endif

endmodule
