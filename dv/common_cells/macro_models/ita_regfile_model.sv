// ita_regfile_model: behavioural model of an ASAP7 1R1W register-file macro, for simulation.
// Write port (i_wr_clk): with i_wr_en, the bits of i_wr_data whose i_wr_mask bit is set are
// stored at i_wr_addr. Read port (i_rd_clk): with i_rd_en, o_rdata takes the word at i_rd_addr
// as it was before the edge (a write at the same edge of the same clock is not seen); after an
// edge without a read o_rdata takes a random value, after one with an unknown i_rd_en an
// unknown value.
// Latency: one read-clock cycle from a read to o_rdata. No handshake, no reset.
module ita_regfile_model #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask,
    input  logic              i_rd_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // A random word (one random 32-bit value repeated) that stands for an undefined output.
  function automatic logic [WIDTH-1:0] scramble();
    return WIDTH'({((WIDTH + 31) / 32) {$urandom}});
  endfunction

  always_ff @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
  end

  // An unknown enable (four-state simulation only, as at gate level out of reset from X) gives
  // unknown read data.
  always_ff @(posedge i_rd_clk) begin
    if ($isunknown(i_rd_en)) begin
      o_rdata <= 'x;
    end else if (i_rd_en) begin
      o_rdata <= mem_r[i_rd_addr];
    end else begin
      o_rdata <= scramble();
    end
  end

  // Immediate assertions at the clock edges, so that the gate-level run in Icarus (which does
  // not parse concurrent assertions) checks them too.
  always @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      a_wr_addr_in_range :
      assert (32'(i_wr_addr) < DEPTH)
      else $error("%m: macro write at address %0d beyond %0d", i_wr_addr, DEPTH);
    end
  end

  always @(posedge i_rd_clk) begin
    if (i_rd_en) begin
      a_rd_addr_in_range :
      assert (32'(i_rd_addr) < DEPTH)
      else $error("%m: macro read at address %0d beyond %0d", i_rd_addr, DEPTH);
    end
  end

endmodule
