// ita_ram_1p: one-port synchronous RAM, the technology wrapper of every one-port array.
// One access per cycle: i_en with i_we writes i_wdata at i_addr; i_en without i_we reads, and
// o_rdata carries the word LATENCY cycles later (1: straight from the storage, 2: through an
// output register that also cuts the macro-row multiplexer from the next stage). o_rdata is
// undefined after a write or a cycle without a read: callers capture it in the right cycle.
// Storage: flops, or with ITA_USE_ASAP7_MACROS, when ita_ram_pkg::ita_sram_1p_use_macros says
// so (always over FLOP_MAX_BITS), a tiling in depth and width onto the ASAP7 one-port SRAM
// macro type that needs the least area (ita_ram_pkg::ita_sram_1p_tiling); the high address bits
// select the macro row, whose macros all see the same address. Without the define, arrays over
// FLOP_MAX_BITS are a behavioural model (simulation only: synthesis stops with an error).
// No reset: the contents are undefined until written.
module ita_ram_1p
  import ita_ram_pkg::*;
#(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned LATENCY = 1,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    // access port
    input  logic              i_en,     // access this cycle
    input  logic              i_we,     // with i_en: 1 writes, 0 reads
    input  logic [ADDR_W-1:0] i_addr,   // below DEPTH
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata   // LATENCY cycles after a read
);

`ifdef ITA_USE_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && ita_sram_1p_use_macros(DEPTH, WIDTH);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be at least 2", DEPTH);
  end
  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end
  if (LATENCY < 1 || LATENCY > 2) begin : g_check_latency
    $error("%m: LATENCY (%0d) must be 1 or 2", LATENCY);
  end
`ifdef SYNTHESIS
  if (!USE_MACROS && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_check_synthesis
    $error("%m: %0d-bit array needs ITA_USE_ASAP7_MACROS in synthesis", DEPTH * WIDTH);
  end
`endif

  // Storage output, one cycle after a read.
  logic [WIDTH-1:0] storage_rdata;

  // ------------------------------------------------------------------------------------------
  // Storage
  // ------------------------------------------------------------------------------------------

  if (USE_MACROS) begin : g_macros
    localparam ita_ram_tiling_t TILING = ita_sram_1p_tiling(DEPTH, WIDTH);
    localparam ita_sram_1p_e MACRO = ita_sram_1p_e'(TILING.macro);
    localparam int unsigned MACRO_DEPTH = SRAM_1P_MACROS[MACRO].depth;
    localparam int unsigned MACRO_WIDTH = SRAM_1P_MACROS[MACRO].width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = TILING.cols;
    localparam int unsigned ROWS = TILING.rows;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned EXT_ADDR_W = MACRO_ADDR_W + ROW_SEL_W;
    localparam int unsigned ROW_BITS = COLS * MACRO_WIDTH;

    logic [  EXT_ADDR_W-1:0]                            addr_ext;
    logic [MACRO_ADDR_W-1:0]                            macro_addr;
    logic [   ROW_SEL_W-1:0]                            row_sel;
    logic [   ROW_SEL_W-1:0]                            rd_row_sel_r;
    logic [    ROW_BITS-1:0]                            wdata_row;
    logic [        ROWS-1:0][COLS-1:0][MACRO_WIDTH-1:0] rdata_tiles;
    logic [    ROW_BITS-1:0]                            rdata_row;

    // Address split: low bits address a word inside every macro, high bits pick the macro row.
    assign addr_ext   = EXT_ADDR_W'(i_addr);
    assign macro_addr = addr_ext[MACRO_ADDR_W-1:0];
    assign row_sel    = addr_ext[EXT_ADDR_W-1:MACRO_ADDR_W];
    assign wdata_row  = ROW_BITS'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        ita_ram_1p_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_en && (row_sel == ROW_SEL_W'(row))),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_row[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_tiles[row][col])
        );
      end
    end

    // The macro row of a read is remembered for the output multiplexer.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_row_sel_r <= row_sel;
      end
    end

    assign rdata_row     = rdata_tiles[rd_row_sel_r];
    assign storage_rdata = rdata_row[WIDTH-1:0];

    if (ROW_BITS > WIDTH) begin : g_unused_bits
      logic unused_rdata_bits;
      assign unused_rdata_bits = ^rdata_row[ROW_BITS-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign storage_rdata = rdata_r;
  end

  // ------------------------------------------------------------------------------------------
  // Output
  // ------------------------------------------------------------------------------------------

  if (LATENCY == 2) begin : g_out_reg
    // A read was issued in the previous cycle: enable of the output register. Not reset: it
    // only decides whether undefined data is captured before the first read.
    logic             rd_done_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      rd_done_r <= i_en && !i_we;
    end

    always_ff @(posedge i_clk) begin
      if (rd_done_r) begin
        rdata_r <= storage_rdata;
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_out_direct
    assign o_rdata = storage_rdata;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every access addresses an existing word.
  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("%m: access at address %0d beyond DEPTH %0d", i_addr, DEPTH);
`endif

endmodule
