// ita_obs_cap_stage: header-byte staging of the capture buffer, core clock.
// Observes the core bus from the ingress aggregator to the parser and writes the first 128
// bytes of every frame into row (tag mod ROWS) of sixteen column RAMs, one 8-byte lane each,
// with the frame's tag in a seventeenth. Lane m of a frame goes to column m. In one word the
// lanes of the frame that ends and of the frame that starts never map to the same column
// (every frame has at least eight lanes, so the ending frame's lanes in the word sit at column
// eight or above the starting frame's), so every column takes at most one write per cycle.
// Pipeline: bus word registered; per column the source lane, row and enable computed into
// registers; column write. The caller reads one row (all columns and the tag) with a
// registered enable and row; o_rd_* follow one cycle later, straight from the RAMs.
// Latency: a bus word reaches the RAMs three cycles after its transfer.
// Handshakes: the bus is observed only (valid and ready); the read port is a pulse.
module ita_obs_cap_stage #(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW    = ita_pkg::ita_core_bits(CFG),
    localparam int unsigned       ROWS  = ita_obs_pkg::cap_stage_rows(CFG),
    localparam int unsigned       ROW_W = $clog2(ROWS)
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset, synchronous, active low
    // core bus, observed
    input logic i_bus_valid,
    input logic i_bus_ready,
    input logic [CW-1:0] i_bus_data,
    input ita_pkg::ita_bus_side_t i_bus_side,
    // row read
    input logic i_rd_en,  // from a register
    input logic [ROW_W-1:0] i_rd_row,  // from a register
    output ita_pkg::ita_pkt_tag_t o_rd_tag,  // the cycle after i_rd_en
    output logic [ita_obs_pkg::HDR_BYTES*8-1:0] o_rd_data  // byte i: frame byte i
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned NC = HDR_LANES;  // columns
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned CNT_W = $clog2(NC + 1);  // lanes seen, saturating at NC
  localparam int unsigned LANE_BITS = LANE_BYTES * 8;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Stage 1: the bus word.
  logic                                     w_v_r;
  logic          [   CW-1:0]                w_data_r;
  ita_bus_side_t                            w_side_r;
  // The frame in progress: its row and the lanes of it already written.
  logic                                     cur_active_r;
  logic          [ROW_W-1:0]                cur_row_r;
  logic          [CNT_W-1:0]                cur_cnt_r;
  logic          [ROW_W-1:0]                sop_row;
  logic          [   LW-1:0]                sop_lane;
  logic          [   LW-1:0]                eop_lane;
  logic                                     one_frame;  // the starting frame also ends in the word
  logic          [   NL-1:0][LANE_BITS-1:0] w_lanes;
  // Stage 2: column writes.
  logic          [   NC-1:0]                col_en;
  logic          [   NC-1:0][    ROW_W-1:0] col_row;
  logic          [   NC-1:0][LANE_BITS-1:0] col_data;
  logic          [   NC-1:0]                col_en_r;
  logic          [   NC-1:0][    ROW_W-1:0] col_row_r;
  logic          [   NC-1:0][LANE_BITS-1:0] col_data_r;
  logic                                     tag_en_r;
  logic          [ROW_W-1:0]                tag_row_r;
  ita_pkt_tag_t                             tag_r;

  // ------------------------------------------------------------------------------------------
  // Stage 1: the word and the frame in progress
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_v_r <= 1'b0;
    end else begin
      w_v_r <= i_bus_valid && i_bus_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bus_valid && i_bus_ready) begin
      w_data_r <= i_bus_data;
      w_side_r <= i_bus_side;
    end
  end

  assign w_lanes = w_data_r;
  assign sop_row = w_side_r.sop_tag[ROW_W-1:0];
  assign sop_lane = LW'(w_side_r.sop_lane);
  assign eop_lane = LW'(w_side_r.eop_byte >> $clog2(LANE_BYTES));
  assign one_frame = w_side_r.sop && w_side_r.eop
                  && (32'(w_side_r.eop_byte) >= 32'(w_side_r.sop_lane) * LANE_BYTES);

  // Counts saturate at NC: lanes past the 128th byte are not kept.
  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] value, int unsigned inc);
    return (32'(value) + inc >= NC) ? CNT_W'(NC) : CNT_W'(32'(value) + inc);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_active_r <= 1'b0;
      cur_cnt_r    <= '0;
      cur_row_r    <= '0;
    end else if (w_v_r) begin
      if (w_side_r.sop) begin
        cur_active_r <= !one_frame;
        cur_row_r    <= sop_row;
        cur_cnt_r    <= sat_add('0, NL - 32'(sop_lane));
      end else if (cur_active_r) begin
        cur_cnt_r <= sat_add(cur_cnt_r, NL);
        if (w_side_r.eop) cur_active_r <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Column select: lane m of the ending (continuing) frame or of the starting frame
  // ------------------------------------------------------------------------------------------

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic                 cont_en;
      logic                 start_en;
      logic        [LW-1:0] cont_lane;
      logic        [LW-1:0] start_lane;
      int unsigned          cont_lanes;  // lanes of the continuing frame in this word
      cont_lanes = (w_side_r.eop && !one_frame) ? 32'(eop_lane) + 1 : NL;
      cont_en = w_v_r && cur_active_r && (c >= 32'(cur_cnt_r)) && (c < 32'(cur_cnt_r) + cont_lanes);
      start_en = w_v_r && w_side_r.sop && (c < NL - 32'(sop_lane));
      cont_lane = LW'(c - 32'(cur_cnt_r));
      start_lane = LW'(c + 32'(sop_lane));
      col_en[c] = cont_en || start_en;
      col_row[c] = cont_en ? cur_row_r : sop_row;
      col_data[c] = w_lanes[cont_en?cont_lane : start_lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_en_r <= '0;
      tag_en_r <= 1'b0;
    end else begin
      col_en_r <= col_en;
      tag_en_r <= w_v_r && w_side_r.sop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned c = 0; c < NC; c++) begin
      if (col_en[c]) begin
        col_row_r[c]  <= col_row[c];
        col_data_r[c] <= col_data[c];
      end
    end
    if (w_v_r && w_side_r.sop) begin
      tag_row_r <= sop_row;
      tag_r     <= w_side_r.sop_tag;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Column RAMs and the tag RAM
  // ------------------------------------------------------------------------------------------

  for (genvar c = 0; c < NC; c++) begin : g_col
    ita_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(LANE_BITS)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rd_clk  (i_clk),
        .i_rst_n   (i_rst_n),
        .i_rd_rst_n(i_rst_n),
        .i_wr_en   (col_en_r[c]),
        .i_wr_addr (col_row_r[c]),
        .i_wr_data (col_data_r[c]),
        .i_rd_en   (i_rd_en),
        .i_rd_addr (i_rd_row),
        .o_rd_data (o_rd_data[c*LANE_BITS+:LANE_BITS])
    );
  end

  ita_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(PKT_TAG_W)
  ) u_tag_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (tag_en_r),
      .i_wr_addr (tag_row_r),
      .i_wr_data (tag_r),
      .i_rd_en   (i_rd_en),
      .i_rd_addr (i_rd_row),
      .o_rd_data (o_rd_tag)
  );

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (!ita_is_pow2(ROWS) || ROWS > (1 << PKT_TAG_W)) begin : g_check_rows
    $error("%m: %0d staging rows must be a power of two within the tag range", ROWS);
  end
  if (NL > NC) begin : g_check_lanes
    $error("%m: a core word wider than the header bytes is not supported");
  end
  if (FRAME_MIN_BYTES <= (NL - 1) * LANE_BYTES) begin : g_check_min_frame
    $error("%m: frames shorter than the core word minus a lane break the column rule");
  end

  // Side fields the staging does not use.
  logic unused_side;
  assign unused_side = ^{w_side_r.sop_port, w_side_r.sop_len, w_side_r.sop_inject,
                         w_side_r.sop_err, w_side_r.eop_err, w_side_r.sop_tag[PKT_TAG_W-1:ROW_W],
                         w_side_r.eop_byte[$clog2(
      LANE_BYTES
  )-1:0]};

`ifndef SYNTHESIS
  // The column rule: the continuing and the starting frame never claim one column.
  for (genvar c = 0; c < NC; c++) begin : g_chk_col
    property p_one_owner;
      @(posedge i_clk) disable iff (!i_rst_n)
        !(w_v_r && cur_active_r && w_side_r.sop && (c >= 32'(cur_cnt_r))
          && (c < 32'(cur_cnt_r) + 32'(eop_lane) + 1) && (c < NL - 32'(sop_lane)) && !one_frame
          && w_side_r.eop);
    endproperty
    a_one_owner :
    assert property (p_one_owner)
    else $error("%m: two frames claim staging column %0d in one word", c);
  end

  property p_sop_while_idle;
    @(posedge i_clk) disable iff (!i_rst_n) w_v_r && w_side_r.sop && cur_active_r |-> w_side_r.eop;
  endproperty
  a_sop_while_idle :
  assert property (p_sop_while_idle)
  else $error("%m: a frame starts before the previous one ended");
`endif

endmodule
