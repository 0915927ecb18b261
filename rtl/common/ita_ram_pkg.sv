// ita_ram_pkg: technology tables and tiling functions of the RAM wrappers.
// Lists the ASAP7 platform's memory macros, the one-port SRAMs and the 1R1W register files, with
// their depth, width and placement footprint, and the constant functions that choose, for a
// requested depth and width, the macro type and the number of macro rows and columns that cover
// the array with the least total footprint. For the register files (which have a per-bit write
// mask) the tiling may also pack several entries into one row of side-by-side macros; an entry
// may then straddle two macros of the row, and each macro writes its part under the mask.
// Flops or macros (ita_sram_1p_use_macros, ita_regfile_use_macros): arrays of at most
// FLOP_MIN_MACRO_BITS bits are flops, arrays over FLOP_MAX_BITS always macros, and arrays in
// between macros only where their tiling has a smaller footprint than the flops would.
// No logic, no latency, no handshake: constants and constant functions only.
package ita_ram_pkg;

  // Largest array kept in flops; every larger array maps to macros in synthesis (the flow
  // refuses larger flop arrays).
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Largest array always kept in flops; a larger one (up to FLOP_MAX_BITS) maps to macros when
  // that takes less area.
  localparam int unsigned FLOP_MIN_MACRO_BITS = 1024;

  // Area of one stored bit in flops with its share of the write decode and read multiplexer, in
  // thousandths of a square micrometre: Lab-min synthesis gives about 3,125 um2 for a 64 x 64
  // flop array.
  localparam int unsigned FLOP_BIT_FOOTPRINT = 763;

  // Largest number of entries packed into one register-file row (a power of two).
  localparam int unsigned MAX_PACK_LOG2 = 5;

  // One macro type: words, bits per word, and placement footprint in thousandths of a square
  // micrometre: the outline of the platform's abstract plus the flow's 2 um halo on every side.
  // The footprint, not the cell area, is the tiling cost, so that many small macros (each with
  // its halo and its share of the output multiplexer) lose against fewer large ones.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned footprint;
  } ita_macro_t;

  // One-port SRAM macros (one read or one write per cycle, no write mask).
  typedef enum int unsigned {
    SRAM_FAKERAM7_64X21   = 0,
    SRAM_FAKERAM7_64X25   = 1,
    SRAM_FAKERAM7_64X28   = 2,
    SRAM_FAKERAM7_64X256  = 3,
    SRAM_FAKERAM7_128X64  = 4,
    SRAM_FAKERAM7_256X32  = 5,
    SRAM_FAKERAM7_256X34  = 6,
    SRAM_FAKERAM7_256X256 = 7,
    SRAM_FAKERAM7_2048X39 = 8,
    SRAM_FAKERAM_256X64   = 9,
    SRAM_FAKERAM_256X128  = 10,
    SRAM_FAKERAM_512X8    = 11,
    SRAM_FAKERAM_64X20    = 12,
    SRAM_FAKERAM_64X22    = 13,
    SRAM_FAKERAM_32X46    = 14
  } ita_sram_1p_e;
  localparam int unsigned NUM_SRAM_1P = 15;

  // Indexed by ita_sram_1p_e.
  localparam ita_macro_t SRAM_1P_MACROS[NUM_SRAM_1P] = '{
      '{depth: 64, width: 21, footprint: 144552},
      '{depth: 64, width: 25, footprint: 171100},
      '{depth: 64, width: 28, footprint: 186300},
      '{depth: 64, width: 256, footprint: 1892300},
      '{depth: 128, width: 64, footprint: 530432},
      '{depth: 256, width: 32, footprint: 568560},
      '{depth: 256, width: 34, footprint: 594780},
      '{depth: 256, width: 256, footprint: 3278000},
      '{depth: 2048, width: 39, footprint: 4150698},
      '{depth: 256, width: 64, footprint: 953120},
      '{depth: 256, width: 128, footprint: 1823360},
      '{depth: 512, width: 8, footprint: 376280},
      '{depth: 64, width: 20, footprint: 141664},
      '{depth: 64, width: 22, footprint: 150328},
      '{depth: 32, width: 46, footprint: 153216}
  };

  // 1R1W register-file macros (one read and one write per cycle, per-bit write mask).
  typedef enum int unsigned {
    REGFILE_32X46  = 0,
    REGFILE_64X64  = 1,
    REGFILE_128X64 = 2
  } ita_regfile_e;
  localparam int unsigned NUM_REGFILE = 3;

  // Indexed by ita_regfile_e.
  localparam ita_macro_t REGFILE_MACROS[NUM_REGFILE] = '{
      '{depth: 32, width: 46, footprint: 209664},
      '{depth: 64, width: 64, footprint: 395520},
      '{depth: 128, width: 64, footprint: 464736}
  };

  // A tiling: macro type, macros side by side (cols), macro rows, entries per row, and the
  // total footprint (cost) in thousandths of a square micrometre.
  typedef struct packed {
    int unsigned     macro;
    int unsigned     cols;
    int unsigned     rows;
    int unsigned     pack_log2;
    longint unsigned cost;
  } ita_ram_tiling_t;

  function automatic int unsigned ita_ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Tiling of a one-port array: the macro type with the least total footprint; on equal
  // footprint the one with fewer macros, then the lower table index.
  function automatic ita_ram_tiling_t ita_sram_1p_tiling(int unsigned depth, int unsigned width);
    ita_ram_tiling_t best;
    longint unsigned best_cost;
    int unsigned     best_count;
    best       = '{macro: 0, cols: 1, rows: 1, pack_log2: 0, cost: '1};
    best_cost  = '1;
    best_count = '1;
    for (int unsigned m = 0; m < NUM_SRAM_1P; m++) begin
      int unsigned     cols;
      int unsigned     rows;
      longint unsigned cost;
      cols = ita_ceil_div(width, SRAM_1P_MACROS[m].width);
      rows = ita_ceil_div(depth, SRAM_1P_MACROS[m].depth);
      cost = longint'(cols * rows) * longint'(SRAM_1P_MACROS[m].footprint);
      if (cost < best_cost || (cost == best_cost && cols * rows < best_count)) begin
        best       = '{macro: m, cols: cols, rows: rows, pack_log2: 0, cost: cost};
        best_cost  = cost;
        best_count = cols * rows;
      end
    end
    return best;
  endfunction

  // Tiling of a 1R1W array: macro type and packing (2**pack_log2 entries per row of cols
  // macros) with the least total footprint; on equal footprint the one with fewer macros,
  // then the smaller packing (narrower read multiplexer), then the lower table index.
  function automatic ita_ram_tiling_t ita_regfile_tiling(int unsigned depth, int unsigned width);
    ita_ram_tiling_t best;
    longint unsigned best_cost;
    int unsigned     best_count;
    best       = '{macro: 0, cols: 1, rows: 1, pack_log2: 0, cost: '1};
    best_cost  = '1;
    best_count = '1;
    for (int unsigned p = 0; p <= MAX_PACK_LOG2; p++) begin
      if ((1 << p) <= depth) begin
        for (int unsigned m = 0; m < NUM_REGFILE; m++) begin
          int unsigned     cols;
          int unsigned     rows;
          longint unsigned cost;
          cols = ita_ceil_div(width << p, REGFILE_MACROS[m].width);
          rows = ita_ceil_div(ita_ceil_div(depth, 1 << p), REGFILE_MACROS[m].depth);
          cost = longint'(cols * rows) * longint'(REGFILE_MACROS[m].footprint);
          if (cost < best_cost || (cost == best_cost && cols * rows < best_count)) begin
            best       = '{macro: m, cols: cols, rows: rows, pack_log2: p, cost: cost};
            best_cost  = cost;
            best_count = cols * rows;
          end
        end
      end
    end
    return best;
  endfunction

  // Area of a depth x width array in flops, in thousandths of a square micrometre.
  function automatic longint unsigned ita_flop_cost(int unsigned depth, int unsigned width);
    return longint'(depth) * longint'(width) * longint'(FLOP_BIT_FOOTPRINT);
  endfunction

  // Whether ita_ram_1p maps an array of depth x width to macros (with ITA_USE_ASAP7_MACROS).
  function automatic bit ita_sram_1p_use_macros(int unsigned depth, int unsigned width);
    if (depth * width > FLOP_MAX_BITS) begin
      return 1'b1;
    end
    if (depth * width <= FLOP_MIN_MACRO_BITS) begin
      return 1'b0;
    end
    return ita_sram_1p_tiling(depth, width).cost < ita_flop_cost(depth, width);
  endfunction

  // Whether ita_ram_1r1w maps an array of depth x width to macros (with ITA_USE_ASAP7_MACROS).
  function automatic bit ita_regfile_use_macros(int unsigned depth, int unsigned width);
    if (depth * width > FLOP_MAX_BITS) begin
      return 1'b1;
    end
    if (depth * width <= FLOP_MIN_MACRO_BITS) begin
      return 1'b0;
    end
    return ita_regfile_tiling(depth, width).cost < ita_flop_cost(depth, width);
  endfunction

endpackage
