// ita_skid_buffer: two-entry valid/ready buffer with registered o_ready, o_valid and o_data.
// No combinational path from i_ready to o_ready: the skid register takes the one word that may
// arrive in the cycle after the output stalls, and o_ready is simply "skid register empty".
// Latency: one cycle. Throughput: one transfer per cycle.
// Handshakes: input i_valid/o_ready/i_data, output o_valid/i_ready/o_data; a transfer happens
// when valid and ready are both high. The upstream holds i_valid and i_data until o_ready.
// Occupancy, for callers that reserve space ahead (the FIFOs): none when !o_valid, one when
// o_valid && o_ready, two when !o_ready. A word offered while one entry or none is held is
// always taken.
module ita_skid_buffer #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // input handshake
    input  logic             i_valid,
    output logic             o_ready,  // registered
    input  logic [WIDTH-1:0] i_data,
    // output handshake
    output logic             o_valid,  // registered
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data    // registered
);

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             accept;  // input word taken this cycle
  logic             out_free;  // output register empty or emptied this cycle
  logic             load_out;  // output register loads (from skid or input)
  logic             load_skid;  // input word parks in the skid register

  assign o_ready   = !skid_valid_r;
  assign accept    = i_valid && o_ready;
  assign out_free  = !out_valid_r || i_ready;
  assign load_out  = out_free && (skid_valid_r || accept);
  assign load_skid = accept && !out_free;

  // Valid flags: the skid register drains into the output register as soon as it is free.
  always_comb begin
    out_valid_nxt = out_valid_r;
    if (out_free) begin
      out_valid_nxt = skid_valid_r || accept;
    end
  end

  always_comb begin
    skid_valid_nxt = skid_valid_r;
    if (load_skid) begin
      skid_valid_nxt = 1'b1;
    end else if (out_free) begin
      skid_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Data registers: the skid word is older than any input word, so it goes out first.
  always_ff @(posedge i_clk) begin
    if (load_out) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_skid) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The upstream holds a refused word.
  property p_in_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |=> i_valid && $stable(
        i_data
    );
  endproperty
  a_in_held :
  assert property (p_in_held)
  else $error("%m: input valid or data changed before o_ready");

  // A refused output word stays.
  property p_out_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    );
  endproperty
  a_out_held :
  assert property (p_out_held)
  else $error("%m: output valid or data changed before i_ready");

  // The skid register is used only behind a full output register.
  property p_skid_behind_out;
    @(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r;
  endproperty
  a_skid_behind_out :
  assert property (p_skid_behind_out)
  else $error("%m: skid register holds a word while the output register is empty");
`endif

endmodule
