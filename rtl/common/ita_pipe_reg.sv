// ita_pipe_reg: one valid/ready pipeline register with registered valid and data outputs.
// Latency: one cycle. Throughput: one transfer per cycle.
// Handshakes: input i_valid/o_ready/i_data, output o_valid/i_ready/o_data; a transfer happens
// when valid and ready are both high. The upstream holds i_valid and i_data until o_ready.
// o_ready = !o_valid || i_ready: the stage takes a new word when it is empty or its word leaves
// in the same cycle, so o_ready depends combinationally on i_ready through this one stage.
// A chain of these stages has a ready path through all of them; where that path is too long,
// use ita_skid_buffer (registered ready) instead.
module ita_pipe_reg #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // input handshake
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // output handshake
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  logic             valid_r;
  logic             valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic             load;

  assign o_ready = !valid_r || i_ready;
  assign load    = i_valid && o_ready;

  always_comb begin
    valid_nxt = valid_r;
    if (o_ready) begin
      valid_nxt = i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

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
`endif

endmodule
