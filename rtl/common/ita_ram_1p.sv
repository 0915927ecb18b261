// ita_ram_1p: one-port synchronous RAM, the technology wrapper of every one-port array.
// One access per cycle: i_en with i_we writes i_wdata at i_addr; i_en without i_we reads, and
// o_rdata carries the word LATENCY cycles later (1: straight from the storage, 2: through an
// output register that also cuts the macro-row multiplexer from the next stage). o_rdata is
// undefined after a write or a cycle without a read: callers capture it in the right cycle.
// REQ_PIPE = 1: the request (enable, write enable, address, data) is registered, one copy per
// macro row, so that every macro pin is driven from a register; the access happens one cycle
// after the ports and o_rdata follows LATENCY cycles after that access.
// Storage: flops, or with ITA_USE_ASAP7_MACROS, when ita_ram_pkg::ita_sram_1p_use_macros says
// so (always over FLOP_MAX_BITS), a tiling in depth and width onto the ASAP7 one-port SRAM
// macro type that needs the least area (ita_ram_pkg::ita_sram_1p_tiling); the high address bits
// select the macro row, whose macros all see the same address. Without the define, arrays over
// FLOP_MAX_BITS are a behavioural model (simulation only: synthesis stops with an error).
// No reset: the contents are undefined until written. i_rst_n (the caller's synchronized reset
// of i_clk's domain) only disables the assertions while it is low.
module ita_ram_1p
  import ita_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = 1,
    parameter bit REQ_PIPE = 1'b0,  // registered request stage (see header)
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,  // assertions only: the caller's reset, no state reset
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
  // A read reaches the storage in this cycle: the port's read, or with REQ_PIPE its copy one
  // cycle later. Not reset: it only decides whether undefined data is captured before the
  // first read.
  logic             acc_read;

  if (REQ_PIPE) begin : g_acc_read_reg
    logic acc_read_r;

    always_ff @(posedge i_clk) begin
      acc_read_r <= i_en && !i_we;
    end

    assign acc_read = acc_read_r;
  end else begin : g_acc_read_direct
    assign acc_read = i_en && !i_we;
  end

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

    logic [ROW_SEL_W-1:0] acc_row_sel;  // macro row of the read that reaches the macros

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic                    hit;
      logic                    ce;
      logic                    we;
      logic [MACRO_ADDR_W-1:0] addr;
      logic [    ROW_BITS-1:0] wdata;

      assign hit = i_en && (row_sel == ROW_SEL_W'(row));

      if (REQ_PIPE) begin : g_req_reg
        // One register copy of the request per macro row, loaded only by accesses to that
        // row: the copies differ in their load enable, so synthesis keeps them apart and each
        // drives only the COLS macros of its row.
        logic                    ce_r;
        logic                    we_r;
        logic [MACRO_ADDR_W-1:0] addr_r;
        logic [    ROW_BITS-1:0] wdata_r;

        always_ff @(posedge i_clk) begin
          ce_r <= hit;
        end

        always_ff @(posedge i_clk) begin
          if (hit) begin
            we_r    <= i_we;
            addr_r  <= macro_addr;
            wdata_r <= wdata_row;
          end
        end

        assign ce    = ce_r;
        assign we    = we_r;
        assign addr  = addr_r;
        assign wdata = wdata_r;
      end else begin : g_req_direct
        assign ce    = hit;
        assign we    = i_we;
        assign addr  = macro_addr;
        assign wdata = wdata_row;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        ita_ram_1p_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (ce),
            .i_we   (we),
            .i_addr (addr),
            .i_wdata(wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_tiles[row][col])
        );
      end
    end

    // The macro row of a read, as it reaches the macros, for the output multiplexer.
    if (REQ_PIPE) begin : g_acc_reg
      logic [ROW_SEL_W-1:0] acc_row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          acc_row_sel_r <= row_sel;
        end
      end

      assign acc_row_sel = acc_row_sel_r;
    end else begin : g_acc_direct
      assign acc_row_sel = row_sel;
    end

    always_ff @(posedge i_clk) begin
      if (acc_read) begin
        rd_row_sel_r <= acc_row_sel;
      end
    end

    assign rdata_row     = rdata_tiles[rd_row_sel_r];
    assign storage_rdata = rdata_row[WIDTH-1:0];

    if (ROW_BITS > WIDTH) begin : g_unused_bits
      logic unused_rdata_bits;
      assign unused_rdata_bits = ^rdata_row[ROW_BITS-1:WIDTH];
    end
  end else begin : g_flops
    logic [ WIDTH-1:0] mem_r     [DEPTH];
    logic [ WIDTH-1:0] rdata_r;
    logic              acc_en;
    logic              acc_we;
    logic [ADDR_W-1:0] acc_addr;
    logic [ WIDTH-1:0] acc_wdata;

    if (REQ_PIPE) begin : g_req_reg
      logic              en_r;
      logic              we_r;
      logic [ADDR_W-1:0] addr_r;
      logic [ WIDTH-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        en_r <= i_en;
      end

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          we_r    <= i_we;
          addr_r  <= i_addr;
          wdata_r <= i_wdata;
        end
      end

      assign acc_en    = en_r;
      assign acc_we    = we_r;
      assign acc_addr  = addr_r;
      assign acc_wdata = wdata_r;
    end else begin : g_req_direct
      assign acc_en    = i_en;
      assign acc_we    = i_we;
      assign acc_addr  = i_addr;
      assign acc_wdata = i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (acc_en && acc_we) begin
        mem_r[acc_addr] <= acc_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (acc_read) begin
        rdata_r <= mem_r[acc_addr];
      end
    end

    assign storage_rdata = rdata_r;
  end

  // ------------------------------------------------------------------------------------------
  // Output
  // ------------------------------------------------------------------------------------------

  if (LATENCY == 2) begin : g_out_reg
    // A read reached the storage in the previous cycle: enable of the output register.
    logic             rd_done_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      rd_done_r <= acc_read;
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
  // Every access addresses an existing word. Off while the caller's reset is low: its enables
  // may be random before its own reset has reached them.
  property p_addr_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("%m: access at address %0d beyond DEPTH %0d", i_addr, DEPTH);
`endif

endmodule
