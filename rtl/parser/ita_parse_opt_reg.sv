// ita_parse_opt_reg: an optional stage-boundary register for a value that travels beside the
// parser's stage chain. With REG = 1 it registers i_data whenever the chain moves (i_advance),
// exactly like a stage register of the chain, so the value stays in step with its slot; with
// REG = 0 it is a wire. Datapath only: no reset (the chain's valid flags qualify the value).
// Latency: one cycle with REG = 1, none with REG = 0. No handshake.
module ita_parse_opt_reg #(
    parameter int unsigned WIDTH = 1,
    parameter bit          REG   = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_advance,  // the chain moves one slot this cycle
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (REG) begin : g_reg
    logic [WIDTH-1:0] data_r;
    always_ff @(posedge i_clk) begin
      if (i_advance) data_r <= i_data;
    end
    assign o_data = data_r;
  end else begin : g_wire
    assign o_data = i_data;
    // Without the register the clock and the chain movement are not needed.
    logic unused_clk;
    assign unused_clk = i_clk ^ i_advance;
  end

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

endmodule
