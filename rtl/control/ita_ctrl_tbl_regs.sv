// ita_ctrl_tbl_regs: the table-access registers of the control unit, core clock: TBL_CMD,
// TBL_INDEX and TBL_WDATA0..3, the read views of the engine's TBL_STATUS, TBL_RDATA0..3 and
// TBL_RESULT_INDEX, and the start of an access.
// In the register file's decode step (i_decode) a TBL_CMD write is merged with the held table
// and operation under the byte strobes, and the place that answers it is decided: this block
// answers the per-port configuration table (TBL_PORT_CFG: READ and WRITE, index below NA),
// undefined table or operation codes and tables whose owner is absent (TBL_OWNED) at once
// (TBL_ERR_OP); the engine sends every other access to the owners. In the execute step
// (i_exec) a go starts the engine (o_eng_start) unless the engine is busy: then the write is
// ignored as a whole and refused (o_go_refused, answered SLVERR by the file). A started
// TBL_PORT_CFG write is handed to the port registers (o_port_cfg_write).
// o_rdata follows i_sel and i_word (registered in the file) and is zero for other selects.
// Latency: decode and execute steps of the file; the engine answers the go.
// Handshakes: none (pulses and levels).
module ita_ctrl_tbl_regs
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter logic [31:0] TBL_OWNED = '1,  // tables whose owner is present
    localparam int unsigned NA = ita_num_all_ports(CFG)
) (
    input  logic                              i_clk,               // core clock
    input  logic                              i_rst_n,             // core reset, synchronous
    // the access being processed by the register file (held from its decode step)
    input  logic                              i_req_write,         // a write access
    input  ita_reg_tag_t                      i_req_tag,
    input  logic            [AXIL_DATA_W-1:0] i_wdata,
    input  logic            [AXIL_STRB_W-1:0] i_wstrb,
    input  logic                              i_decode,            // decode step
    input  logic                              i_decode_cmd,        // the address is TBL_CMD
    input  logic                              i_exec,              // execute step
    input  logic                              i_abandon,           // the access is dropped
    input  ita_reg_sel_e                      i_sel,               // registered select
    input  logic            [            1:0] i_word,              // registered word field
    output logic            [AXIL_DATA_W-1:0] o_rdata,
    output logic                              o_cmd_go,            // decoded access is a go
    output logic                              o_go_refused,        // go while the engine runs
    // per-port configuration: read by TBL_PORT_CFG, written by it
    input  ita_port_cfg_t   [         NA-1:0] i_port_cfg,
    output logic                              o_port_cfg_write,    // pulse
    output logic            [TBL_INDEX_W-1:0] o_port_cfg_index,
    output ita_port_cfg_t                     o_port_cfg_wdata,
    // table-access engine
    output logic                              o_eng_start,         // pulse
    output ita_reg_tag_t                      o_eng_tag,
    output ita_tbl_req_t                      o_eng_req,
    output logic                              o_eng_local,
    output ita_tbl_status_e                   o_eng_local_status,
    output logic            [ TBL_DATA_W-1:0] o_eng_local_rdata,
    input  logic                              i_eng_busy,
    input  logic                              i_eng_done,
    input  ita_tbl_status_e                   i_eng_status,
    input  logic            [ TBL_DATA_W-1:0] i_eng_rdata,
    input  logic            [TBL_INDEX_W-1:0] i_eng_result_index
);

  localparam int unsigned DW = AXIL_DATA_W;
  localparam int unsigned TABLE_W = $bits(ita_table_e);
  localparam int unsigned OP_W = $bits(ita_tbl_op_e);
  localparam int unsigned PCFG_W = $bits(ita_port_cfg_t);

  // Configuration of one port by a (possibly out-of-range) index; zero when out of range.
  function automatic ita_port_cfg_t port_cfg_at(ita_port_cfg_t [NA-1:0] cfgs,
                                                logic [TBL_INDEX_W-1:0] index);
    ita_port_cfg_t value;
    value = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      if (index == TBL_INDEX_W'(port)) value = cfgs[port];
    end
    return value;
  endfunction

  // Table-access registers.
  ita_table_e                                   tbl_table_r;
  ita_tbl_op_e                                  tbl_op_r;
  logic            [   TBL_INDEX_W-1:0]         tbl_index_r;
  logic            [TBL_DATA_WORDS-1:0][DW-1:0] tbl_wdata_r;
  logic                                         exec_write;
  // Decode step.
  logic            [            DW-1:0]         cmd_merged;
  ita_table_e                                   cmd_table_nxt;
  ita_tbl_op_e                                  cmd_op_nxt;
  logic                                         cmd_go_nxt;
  logic                                         tbl_known;  // a defined table code
  logic                                         tbl_index_in_range;
  logic                                         local_nxt;
  ita_tbl_status_e                              local_status_nxt;
  logic                                         local_write_nxt;
  logic            [    TBL_DATA_W-1:0]         local_rdata_nxt;
  ita_table_e                                   cmd_table_r;  // merged table of the access
  ita_tbl_op_e                                  cmd_op_r;  // merged op of the access
  logic                                         cmd_go_r;  // the access is a TBL_CMD go
  logic                                         local_r;
  ita_tbl_status_e                              local_status_r;
  logic                                         local_write_r;
  logic            [    TBL_DATA_W-1:0]         local_rdata_r;

  assign exec_write = i_exec && i_req_write;

  // ------------------------------------------------------------------------------------------
  // Decode: table command of a TBL_CMD write, and where it is answered
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic [DW-1:0] cmd_image;
    cmd_image = '0;
    cmd_image[TBL_CMD_TABLE_LSB+:TABLE_W] = tbl_table_r;
    cmd_image[TBL_CMD_OP_LSB+:OP_W] = tbl_op_r;
    cmd_merged = ita_strobe_merge(cmd_image, i_wdata, i_wstrb);
    cmd_table_nxt = ita_table_e'(cmd_merged[TBL_CMD_TABLE_LSB+:TABLE_W]);
    cmd_op_nxt = ita_tbl_op_e'(cmd_merged[TBL_CMD_OP_LSB+:OP_W]);
    cmd_go_nxt = i_req_write && i_decode_cmd && cmd_merged[TBL_CMD_GO_BIT]
              && i_wstrb[TBL_CMD_GO_BIT/8];
  end

  assign tbl_known          = tbl_defined(cmd_table_nxt);
  assign tbl_index_in_range = (tbl_index_r < TBL_INDEX_W'(NA));

  // The per-port configuration table belongs to the control unit; undefined table or operation
  // codes and tables whose owner is absent end at once with an operation error instead of a
  // timeout.
  always_comb begin
    local_nxt        = 1'b0;
    local_status_nxt = TBL_OK;
    local_write_nxt  = 1'b0;
    local_rdata_nxt  = '0;
    if (!tbl_known || cmd_op_nxt > TBL_OP_SEARCH || !TBL_OWNED[cmd_table_nxt]) begin
      local_nxt        = 1'b1;
      local_status_nxt = TBL_ERR_OP;
    end else if (cmd_table_nxt == TBL_PORT_CFG) begin
      local_nxt = 1'b1;
      if (!(cmd_op_nxt inside {TBL_OP_READ, TBL_OP_WRITE})) begin
        local_status_nxt = TBL_ERR_OP;
      end else if (!tbl_index_in_range) begin
        local_status_nxt = TBL_ERR_RANGE;
      end else begin
        local_write_nxt = (cmd_op_nxt == TBL_OP_WRITE);
        if (cmd_op_nxt == TBL_OP_READ) begin
          local_rdata_nxt = TBL_DATA_W'(port_cfg_at(i_port_cfg, tbl_index_r));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decode) begin
      cmd_table_r    <= cmd_table_nxt;
      cmd_op_r       <= cmd_op_nxt;
      local_r        <= local_nxt;
      local_status_r <= local_status_nxt;
      local_write_r  <= local_write_nxt;
      local_rdata_r  <= local_rdata_nxt;
    end
  end

  // The go flag is control state: it decides whether the register file answers the access.
  // An access abandoned at a control reset (i_abandon) never reaches its execute step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      cmd_go_r <= 1'b0;
    end else if (i_decode) begin
      cmd_go_r <= cmd_go_nxt;
    end else if (i_exec) begin
      cmd_go_r <= 1'b0;
    end
  end

  assign o_cmd_go     = cmd_go_r;
  assign o_go_refused = cmd_go_r && i_eng_busy;

  // ------------------------------------------------------------------------------------------
  // Registers and the engine start
  // ------------------------------------------------------------------------------------------

  // A TBL_CMD write with go while the engine is busy is ignored as a whole.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_table_r <= TBL_PORT_CFG;
      tbl_op_r    <= TBL_OP_READ;
      tbl_index_r <= '0;
      tbl_wdata_r <= '0;
    end else if (exec_write) begin
      if ((i_sel == SEL_TBL_CMD) && !o_go_refused) begin
        tbl_table_r <= cmd_table_r;
        tbl_op_r    <= cmd_op_r;
      end
      if (i_sel == SEL_TBL_INDEX) begin
        tbl_index_r <= TBL_INDEX_W'(ita_strobe_merge(DW'(tbl_index_r), i_wdata, i_wstrb));
      end
      if (i_sel == SEL_TBL_WDATA) begin
        tbl_wdata_r[i_word] <= ita_strobe_merge(tbl_wdata_r[i_word], i_wdata, i_wstrb);
      end
    end
  end

  assign o_eng_start        = cmd_go_r && i_exec && !o_go_refused;
  assign o_eng_tag          = i_req_tag;
  assign o_eng_local        = local_r;
  assign o_eng_local_status = local_status_r;
  assign o_eng_local_rdata  = local_rdata_r;

  always_comb begin
    o_eng_req          = '0;
    o_eng_req.table_id = cmd_table_r;
    o_eng_req.op       = cmd_op_r;
    o_eng_req.index    = tbl_index_r;
    o_eng_req.wdata    = tbl_wdata_r;
  end

  // A started TBL_PORT_CFG write (the index was range-checked at decode).
  assign o_port_cfg_write = o_eng_start && local_write_r;
  assign o_port_cfg_index = tbl_index_r;
  assign o_port_cfg_wdata = ita_port_cfg_t'(tbl_wdata_r[0][PCFG_W-1:0]);

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_rdata = '0;
    unique case (i_sel)
      SEL_TBL_CMD: begin
        o_rdata[TBL_CMD_TABLE_LSB+:TABLE_W] = tbl_table_r;
        o_rdata[TBL_CMD_OP_LSB+:OP_W]       = tbl_op_r;
      end
      SEL_TBL_INDEX:        o_rdata = DW'(tbl_index_r);
      SEL_TBL_WDATA:        o_rdata = tbl_wdata_r[i_word];
      SEL_TBL_RDATA:        o_rdata = i_eng_rdata[DW*i_word+:DW];
      SEL_TBL_STATUS: begin
        o_rdata[TBL_STATUS_BUSY_BIT]                          = i_eng_busy;
        o_rdata[TBL_STATUS_DONE_BIT]                          = i_eng_done;
        o_rdata[TBL_STATUS_CODE_LSB+:$bits(ita_tbl_status_e)] = i_eng_status;
      end
      SEL_TBL_RESULT_INDEX: o_rdata = DW'(i_eng_result_index);
      default:              o_rdata = '0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (PCFG_W > DW) begin : g_check_port_cfg
    $error("%m: ita_port_cfg_t (%0d bits) does not fit TBL_WDATA0", PCFG_W);
  end

`ifndef SYNTHESIS
  property p_eng_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_eng_start |-> !i_eng_busy;
  endproperty
  a_eng_start_idle :
  assert property (p_eng_start_idle)
  else $error("%m: table access started while the engine is busy");

  // A go is decoded only from a write to TBL_CMD and lives for the decode-to-execute step.
  property p_go_one_step;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_go |-> i_exec && (i_sel == SEL_TBL_CMD);
  endproperty
  a_go_one_step :
  assert property (p_go_one_step)
  else $error("%m: table go outside the execute step of a TBL_CMD write");
`endif

endmodule
