// ita_sram_1p_model: behavioural model of an ASAP7 one-port SRAM macro, for simulation only.
// On a rising edge with i_ce high: i_we high stores i_wdata at i_addr, i_we low reads the word
// at i_addr onto o_rdata. After any other edge (a write, or no access) o_rdata takes a random
// value, so that a caller relying on a held or write-through output fails its test; after an
// edge with an unknown i_ce (or i_we with i_ce), o_rdata is unknown.
// Latency: one cycle from a read to o_rdata. No handshake, no reset.
module ita_sram_1p_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // A random word (one random 32-bit value repeated) that stands for an undefined output.
  function automatic logic [WIDTH-1:0] scramble();
    return WIDTH'({((WIDTH + 31) / 32) {$urandom}});
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  // An unknown enable (four-state simulation only, as at gate level out of reset from X) gives
  // unknown read data.
  always_ff @(posedge i_clk) begin
    if ($isunknown(i_ce) || (i_ce && $isunknown(i_we))) begin
      o_rdata <= 'x;
    end else if (i_ce && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end else begin
      o_rdata <= scramble();
    end
  end

  // Immediate assertions at the clock edge, so that the gate-level run in Icarus (which does
  // not parse concurrent assertions) checks them too.
  always @(posedge i_clk) begin
    if (i_ce) begin
      a_addr_in_range :
      assert (32'(i_addr) < DEPTH)
      else $error("%m: macro access at address %0d beyond %0d", i_addr, DEPTH);
    end
  end

endmodule
