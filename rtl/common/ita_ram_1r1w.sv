// ita_ram_1r1w: RAM with one write port and one read port, the technology wrapper of every
// two-port array. Each cycle may write i_wr_data at i_wr_addr and read i_rd_addr; o_rd_data
// carries the word one read-clock cycle after i_rd_en and is undefined after a cycle without a
// read. DUAL_CLOCK = 0: both ports run on i_clk (i_rd_clk unused) and a read of the address
// written in the same cycle returns the OLD word: a caller that needs the new one forwards it.
// DUAL_CLOCK = 1: the write port runs on i_clk, the read port on i_rd_clk; the caller never
// reads a word while it may be being written.
// WR_PIPE = 1: the write request is registered (one copy per macro row) and reaches the array
// one write-clock cycle later; with DUAL_CLOCK = 0 a read in the next cycle of that address
// takes the pending word (bypass), so the port behaviour equals WR_PIPE = 0. With DUAL_CLOCK =
// 1 there is no bypass: the caller's no-read window grows by one write-clock cycle.
// RD_BYPASS = 0 (with WR_PIPE = 1, DUAL_CLOCK = 0): no bypass either, so the read address
// drives only the macro pins (no compare); the caller never reads an address in the cycle
// after its port write (asserted).
// Storage: flops, or with ITA_USE_ASAP7_MACROS, when ita_ram_pkg::ita_regfile_use_macros says
// so (always over FLOP_MAX_BITS) or FORCE_MACROS is set, a tiling onto the ASAP7 1R1W register
// files (ita_ram_pkg::ita_regfile_tiling). Narrow entries are packed 2**k per row of side-by-side
// macros and written under the per-bit mask; the read selects the entry of the row after the
// macro output. Without the define, arrays over FLOP_MAX_BITS are a behavioural model. No
// reset: the contents are undefined until written; i_rst_n and i_rd_rst_n only gate assertions.
module ita_ram_1r1w
  import ita_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit DUAL_CLOCK = 1'b0,
    parameter bit WR_PIPE = 1'b0,  // registered write stage (see header)
    parameter bit RD_BYPASS = 1'b1,  // with WR_PIPE: forward the pending write (see header)
    parameter bit FORCE_MACROS = 1'b0,  // with the macros enabled, use them at any size
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,       // write port; read port too when DUAL_CLOCK = 0
    input  logic              i_rd_clk,    // read port when DUAL_CLOCK = 1
    // resets, assertions only (no state reset): i_clk's domain; the read clock's domain when
    // DUAL_CLOCK = 1 (unused when DUAL_CLOCK = 0)
    input  logic              i_rst_n,
    input  logic              i_rd_rst_n,
    // write port
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,   // below DEPTH
    input  logic [ WIDTH-1:0] i_wr_data,
    // read port
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,   // below DEPTH
    output logic [ WIDTH-1:0] o_rd_data    // one read-clock cycle after i_rd_en
);

`ifdef ITA_USE_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit SIZE_MACROS = ita_regfile_use_macros(DEPTH, WIDTH);
  localparam bit USE_MACROS = MACROS_ENABLED && (FORCE_MACROS || SIZE_MACROS);
  // The pending write is forwarded only when both ports share the clock.
  localparam bit BYPASS = WR_PIPE && !DUAL_CLOCK && RD_BYPASS;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be at least 2", DEPTH);
  end
  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end
`ifdef SYNTHESIS
  if (!USE_MACROS && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_check_synthesis
    $error("%m: %0d-bit array needs ITA_USE_ASAP7_MACROS in synthesis", DEPTH * WIDTH);
  end
`endif

  // Read-port clock and the reset of its domain (the assertions' only).
  logic rd_clk;
  logic rd_rst_n;

  if (DUAL_CLOCK) begin : g_dual_clock
    assign rd_clk   = i_rd_clk;
    assign rd_rst_n = i_rd_rst_n;
  end else begin : g_single_clock
    logic unused_rd_clk;
    assign unused_rd_clk = i_rd_clk ^ i_rd_rst_n;
    assign rd_clk        = i_clk;
    assign rd_rst_n      = i_rst_n;
  end

  // ------------------------------------------------------------------------------------------
  // Write stage
  // ------------------------------------------------------------------------------------------

  // Write request as it reaches the flop array and the bypass compare: the ports, or with
  // WR_PIPE their copy registered at the write clock. The macro tiling keeps its own copies,
  // one per macro row, so that this copy drives only the flop array or the compare.
  logic              wr_en_q;
  logic [ADDR_W-1:0] wr_addr_q;
  logic [ WIDTH-1:0] wr_data_q;
  logic [ WIDTH-1:0] rd_data_mem;  // storage output, one read-clock cycle after i_rd_en

  if (WR_PIPE) begin : g_wr_pipe
    // Not reset (the wrapper has none): before the first edge the pending write may store an
    // undefined word at an undefined address. Every word is undefined until written and every
    // write of the caller lands at a later edge, so this is invisible at the ports.
    always_ff @(posedge i_clk) begin
      wr_en_q <= i_wr_en;
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        wr_addr_q <= i_wr_addr;
        wr_data_q <= i_wr_data;
      end
    end
  end else begin : g_wr_direct
    assign wr_en_q   = i_wr_en;
    assign wr_addr_q = i_wr_addr;
    assign wr_data_q = i_wr_data;
  end

  // ------------------------------------------------------------------------------------------
  // Storage
  // ------------------------------------------------------------------------------------------

  if (USE_MACROS) begin : g_macros
    localparam ita_ram_tiling_t TILING = ita_regfile_tiling(DEPTH, WIDTH);
    localparam ita_regfile_e MACRO = ita_regfile_e'(TILING.macro);
    localparam int unsigned MACRO_DEPTH = REGFILE_MACROS[MACRO].depth;
    localparam int unsigned MACRO_WIDTH = REGFILE_MACROS[MACRO].width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = TILING.cols;
    localparam int unsigned ROWS = TILING.rows;
    localparam int unsigned PACK_LOG2 = TILING.pack_log2;
    localparam int unsigned PACK = 1 << PACK_LOG2;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ENTRY_SEL_W = (PACK_LOG2 > 0) ? PACK_LOG2 : 1;
    localparam int unsigned LINE_W = MACRO_ADDR_W + ROW_SEL_W;
    localparam int unsigned EXT_ADDR_W = PACK_LOG2 + LINE_W;
    localparam int unsigned ROW_BITS = COLS * MACRO_WIDTH;

    // Decoded write address: entry within the row, word within the macros, macro row.
    logic [  EXT_ADDR_W-1:0]                                    wr_addr_ext;
    logic [      LINE_W-1:0]                                    wr_line;
    logic [ ENTRY_SEL_W-1:0]                                    wr_entry;
    logic [MACRO_ADDR_W-1:0]                                    wr_macro_addr;
    logic [   ROW_SEL_W-1:0]                                    wr_row_sel;
    // Write request at the pins of each macro row.
    logic [        ROWS-1:0]                                    row_wr_en;
    logic [        ROWS-1:0][MACRO_ADDR_W-1:0]                  row_wr_addr;
    logic [        ROWS-1:0][    ROW_BITS-1:0]                  row_wr_data;
    logic [        ROWS-1:0][    ROW_BITS-1:0]                  row_wr_mask;
    // Decoded read address and the selects remembered for the output multiplexer.
    logic [  EXT_ADDR_W-1:0]                                    rd_addr_ext;
    logic [      LINE_W-1:0]                                    rd_line;
    logic [ ENTRY_SEL_W-1:0]                                    rd_entry;
    logic [MACRO_ADDR_W-1:0]                                    rd_macro_addr;
    logic [   ROW_SEL_W-1:0]                                    rd_row_sel;
    logic [ ENTRY_SEL_W-1:0]                                    rd_entry_r;
    logic [   ROW_SEL_W-1:0]                                    rd_row_sel_r;
    logic [        ROWS-1:0][        COLS-1:0][MACRO_WIDTH-1:0] rd_data_tiles;
    logic [    ROW_BITS-1:0]                                    rd_data_row;

    // The flop-array copy of the write request is used only by the bypass compare here.
    if (!BYPASS) begin : g_unused_wr_q
      logic unused_wr_q;
      assign unused_wr_q = ^{wr_en_q, wr_addr_q, wr_data_q};
    end

    assign wr_addr_ext   = EXT_ADDR_W'(i_wr_addr);
    assign wr_line       = LINE_W'(wr_addr_ext >> PACK_LOG2);
    assign wr_entry      = ENTRY_SEL_W'(wr_addr_ext & EXT_ADDR_W'(PACK - 1));
    assign wr_macro_addr = wr_line[MACRO_ADDR_W-1:0];
    assign wr_row_sel    = wr_line[LINE_W-1:MACRO_ADDR_W];

    assign rd_addr_ext   = EXT_ADDR_W'(i_rd_addr);
    assign rd_line       = LINE_W'(rd_addr_ext >> PACK_LOG2);
    assign rd_entry      = ENTRY_SEL_W'(rd_addr_ext & EXT_ADDR_W'(PACK - 1));
    assign rd_macro_addr = rd_line[MACRO_ADDR_W-1:0];
    assign rd_row_sel    = rd_line[LINE_W-1:MACRO_ADDR_W];

    if (WR_PIPE) begin : g_row_pipe
      // One register copy of the request per macro row, loaded only by writes to that row:
      // the copies differ in their load enable, so synthesis cannot merge them into one
      // register of the whole array's fan-out. Each copy drives COLS macros (enable,
      // address), PACK macro data pins per data bit and WIDTH mask pins per entry select.
      for (genvar row = 0; row < ROWS; row++) begin : g_row_wr
        logic                    wr_hit;
        logic                    wr_en_r;
        logic [MACRO_ADDR_W-1:0] wr_addr_r;
        logic [       WIDTH-1:0] wr_data_r;
        logic [        PACK-1:0] wr_entry_r;  // one-hot entry of the row being written

        assign wr_hit = i_wr_en && (wr_row_sel == ROW_SEL_W'(row));

        always_ff @(posedge i_clk) begin
          wr_en_r <= wr_hit;
        end

        always_ff @(posedge i_clk) begin
          if (wr_hit) begin
            wr_addr_r <= wr_macro_addr;
            wr_data_r <= i_wr_data;
            for (int unsigned entry = 0; entry < PACK; entry++) begin
              wr_entry_r[entry] <= (wr_entry == ENTRY_SEL_W'(entry));
            end
          end
        end

        // The entry is replicated at every packed position; the mask writes only its own.
        always_comb begin
          row_wr_data[row] = '0;
          row_wr_mask[row] = '0;
          for (int unsigned entry = 0; entry < PACK; entry++) begin
            row_wr_data[row][entry*WIDTH+:WIDTH] = wr_data_r;
            row_wr_mask[row][entry*WIDTH+:WIDTH] = {WIDTH{wr_entry_r[entry]}};
          end
        end

        assign row_wr_en[row]   = wr_en_r;
        assign row_wr_addr[row] = wr_addr_r;
      end
    end else begin : g_row_direct
      logic [ROW_BITS-1:0] wr_data_row;
      logic [ROW_BITS-1:0] wr_mask_row;

      // The entry is replicated at every packed position; the mask writes only the addressed
      // one.
      always_comb begin
        wr_data_row = '0;
        wr_mask_row = '0;
        for (int unsigned entry = 0; entry < PACK; entry++) begin
          wr_data_row[entry*WIDTH+:WIDTH] = i_wr_data;
          wr_mask_row[entry*WIDTH+:WIDTH] = {WIDTH{wr_entry == ENTRY_SEL_W'(entry)}};
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row_wr
        assign row_wr_en[row]   = i_wr_en && (wr_row_sel == ROW_SEL_W'(row));
        assign row_wr_addr[row] = wr_macro_addr;
        assign row_wr_data[row] = wr_data_row;
        assign row_wr_mask[row] = wr_mask_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        ita_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .i_wr_clk (i_clk),
            .i_wr_en  (row_wr_en[row]),
            .i_wr_addr(row_wr_addr[row]),
            .i_wr_data(row_wr_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_wr_mask(row_wr_mask[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_clk (rd_clk),
            .i_rd_en  (i_rd_en && (rd_row_sel == ROW_SEL_W'(row))),
            .i_rd_addr(rd_macro_addr),
            .o_rd_data(rd_data_tiles[row][col])
        );
      end
    end

    always_ff @(posedge rd_clk) begin
      if (i_rd_en) begin
        rd_row_sel_r <= rd_row_sel;
        rd_entry_r   <= rd_entry;
      end
    end

    assign rd_data_row = rd_data_tiles[rd_row_sel_r];
    assign rd_data_mem = rd_data_row[rd_entry_r*WIDTH+:WIDTH];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (wr_en_q) begin
        mem_r[wr_addr_q] <= wr_data_q;
      end
    end

    // The read samples the array before the same edge's write lands: old data.
    always_ff @(posedge rd_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign rd_data_mem = rd_data_r;
  end

  // ------------------------------------------------------------------------------------------
  // Read bypass of the pending write
  // ------------------------------------------------------------------------------------------

  if (BYPASS) begin : g_bypass
    logic             byp_hit;  // this read targets the word the array stores at this edge
    logic             byp_r;
    logic [WIDTH-1:0] byp_data_r;

    // The array reads the old word at the edge where the pending write lands, so a read of
    // that address in the cycle after the port write takes the pending word instead. The
    // compare is on the full address: a pending write to another entry of the same packed
    // row is masked off in the macros and does not change the word read.
    assign byp_hit = wr_en_q && (wr_addr_q == i_rd_addr);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        byp_r <= byp_hit;
      end
    end

    // The pending word is captured at every read while a write is pending, hit or not, so
    // that the address compare drives only byp_r and not the enables of the whole word.
    always_ff @(posedge i_clk) begin
      if (i_rd_en && wr_en_q) begin
        byp_data_r <= wr_data_q;
      end
    end

    assign o_rd_data = byp_r ? byp_data_r : rd_data_mem;
  end else begin : g_no_bypass
    assign o_rd_data = rd_data_mem;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every property is off while its port's reset is low: the callers' enables may be random
  // before their own reset has reached them.
  property p_wr_addr_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_wr_addr_in_range :
  assert property (p_wr_addr_in_range)
  else $error("%m: write at address %0d beyond DEPTH %0d", i_wr_addr, DEPTH);

  property p_rd_addr_in_range;
    @(posedge rd_clk) disable iff (!rd_rst_n) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  a_rd_addr_in_range :
  assert property (p_rd_addr_in_range)
  else $error("%m: read at address %0d beyond DEPTH %0d", i_rd_addr, DEPTH);

  if (BYPASS) begin : g_assert_bypass
    // A read of the word written in the previous cycle returns that word.
    property p_bypass_returns_pending;
      @(posedge i_clk) disable iff (!i_rst_n) (i_rd_en && wr_en_q && (wr_addr_q == i_rd_addr)) |=> (o_rd_data == $past(
          wr_data_q
      ));
    endproperty
    a_bypass_returns_pending :
    assert property (p_bypass_returns_pending)
    else $error("%m: read of the pending write returned another word");
  end

  if (WR_PIPE && !DUAL_CLOCK && !RD_BYPASS) begin : g_assert_no_bypass
    // Without the bypass the array would return the old word: the caller keeps off it.
    property p_no_read_of_pending;
      @(posedge i_clk) disable iff (!i_rst_n) i_rd_en && wr_en_q |-> (wr_addr_q != i_rd_addr);
    endproperty
    a_no_read_of_pending :
    assert property (p_no_read_of_pending)
    else $error("%m: read of address %0d in the cycle after its write (no bypass)", i_rd_addr);
  end

  if (WR_PIPE) begin : g_assert_pipe
    // The pending write is the port write of the previous cycle.
    property p_pipe_follows_port;
      @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |=> (wr_en_q && (wr_addr_q == $past(
          i_wr_addr
      )));
    endproperty
    a_pipe_follows_port :
    assert property (p_pipe_follows_port)
    else $error("%m: write stage lost the write to %0d", $past(i_wr_addr));
  end
`endif

endmodule
