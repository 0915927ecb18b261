// ita_ctrl_port_regs: per-port configuration and the learning and aging registers of the
// control unit, core clock: PORT_CTRL, PORT_VLAN and PORT_LEARN_LIMIT of every port (the CPU
// port last), writes of the TBL_PORT_CFG table, AGE_CTRL and AGE_TIME, and the read views of
// the exact-match engine's learn and age counters, learned entries and AGE_STATUS.
// The register file decodes one access at a time. In its decode step (i_decode) this block
// registers the configuration and the learned entries of the decoded port (i_decode_port),
// so that the read data and the strobe merge of the execute step start at flops; o_rdata
// follows i_sel, i_port and i_word (registered in the file) and is zero for other selects.
// A write lands at the edge of i_write under the byte strobes; a TBL_PORT_CFG write
// (i_tbl_write, index range-checked by the file) replaces the whole configuration of a port.
// Latency: none for reads after the decode step, one edge for writes. Handshakes: none.
module ita_ctrl_port_regs
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
#(
    parameter  ita_cfg_t    CFG        = ITA_CFG_EDGE_SWITCH,
    parameter  int unsigned PORT_IDX_W = 4,                      // port field of an address
    localparam int unsigned NA         = ita_num_all_ports(CFG)
) (
    input  logic                               i_clk,          // core clock
    input  logic                               i_rst_n,        // core reset, synchronous
    // decode step of the register file
    input  logic                               i_decode,       // registers the port's view
    input  logic             [ PORT_IDX_W-1:0] i_decode_port,  // port field being decoded
    // execute step: the decoded access
    input  ita_reg_sel_e                       i_sel,
    input  logic             [ PORT_IDX_W-1:0] i_port,         // port field, registered
    input  logic             [            1:0] i_word,         // word field, registered
    input  logic                               i_write,        // pulse: write the access
    input  logic             [AXIL_DATA_W-1:0] i_wdata,
    input  logic             [AXIL_STRB_W-1:0] i_wstrb,
    output logic             [AXIL_DATA_W-1:0] o_rdata,
    // TBL_PORT_CFG write (index below NA)
    input  logic                               i_tbl_write,    // pulse
    input  logic             [TBL_INDEX_W-1:0] i_tbl_index,
    input  ita_port_cfg_t                      i_tbl_wdata,
    // configuration outputs and the exact-match engine's statistics
    output ita_port_cfg_t    [         NA-1:0] o_port_cfg,
    output ita_age_cfg_t                       o_age_cfg,
    input  ita_learn_stats_t                   i_learn_stats
);

  localparam int unsigned DW = AXIL_DATA_W;

  ita_port_cfg_t    [NA-1:0] port_cfg_r;
  ita_port_cfg_t    [NA-1:0] port_cfg_nxt;
  ita_port_cfg_t             port_sel_cfg_r;  // configuration of the decoded port
  ita_learn_count_t          port_sel_learned_r;  // learned entries of the decoded port
  ita_age_cfg_t              age_cfg_r;

  // ------------------------------------------------------------------------------------------
  // Decode step: the selected port's view
  // ------------------------------------------------------------------------------------------

  // The port field of an address may name no port (other registers): zero then.
  always_ff @(posedge i_clk) begin
    if (i_decode) begin
      port_sel_cfg_r     <= '0;
      port_sel_learned_r <= '0;
      for (int unsigned port = 0; port < NA; port++) begin
        if (32'(i_decode_port) == port) begin
          port_sel_cfg_r     <= port_cfg_r[port];
          port_sel_learned_r <= i_learn_stats.learned[port];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-port configuration: PORT_CTRL, PORT_VLAN, PORT_LEARN_LIMIT and TBL_PORT_CFG writes
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic             [   DW-1:0] ctrl_image;
    logic             [   DW-1:0] ctrl_merged;
    logic             [VID_W-1:0] vlan_merged;
    ita_learn_count_t             limit_merged;
    port_cfg_nxt = port_cfg_r;
    ctrl_image = '0;
    ctrl_image[PORT_CTRL_ENABLE_BIT] = port_sel_cfg_r.enable;
    ctrl_image[PORT_CTRL_LEARN_BIT] = port_sel_cfg_r.learn_enable;
    ctrl_image[PORT_CTRL_MOVE_TRAP_BIT] = port_sel_cfg_r.move_trap;
    ctrl_merged = ita_strobe_merge(ctrl_image, i_wdata, i_wstrb);
    limit_merged =
        LEARN_COUNT_W'(ita_strobe_merge(DW'(port_sel_cfg_r.learn_limit), i_wdata, i_wstrb));
    vlan_merged = VID_W'(ita_strobe_merge(DW'(port_sel_cfg_r.default_vid), i_wdata, i_wstrb));
    for (int unsigned port = 0; port < NA; port++) begin
      if (i_write && (32'(i_port) == port)) begin
        if (i_sel == SEL_PORT_CTRL) begin
          port_cfg_nxt[port].enable       = ctrl_merged[PORT_CTRL_ENABLE_BIT];
          port_cfg_nxt[port].learn_enable = ctrl_merged[PORT_CTRL_LEARN_BIT];
          port_cfg_nxt[port].move_trap    = ctrl_merged[PORT_CTRL_MOVE_TRAP_BIT];
        end
        if (i_sel == SEL_PORT_VLAN) begin
          port_cfg_nxt[port].default_vid = vlan_merged;
        end
        if (i_sel == SEL_PORT_LEARN_LIMIT) begin
          port_cfg_nxt[port].learn_limit = limit_merged;
        end
      end
      if (i_tbl_write && (i_tbl_index == TBL_INDEX_W'(port))) begin
        port_cfg_nxt[port] = i_tbl_wdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned port = 0; port < NA; port++) begin
        port_cfg_r[port].enable       <= PORT_ENABLE_RESET;
        port_cfg_r[port].learn_enable <= PORT_LEARN_RESET;
        port_cfg_r[port].default_vid  <= PORT_VID_RESET;
        port_cfg_r[port].move_trap    <= PORT_MOVE_TRAP_RESET;
        port_cfg_r[port].learn_limit  <= PORT_LEARN_LIMIT_RESET;
      end
    end else begin
      port_cfg_r <= port_cfg_nxt;
    end
  end

  assign o_port_cfg = port_cfg_r;

  // ------------------------------------------------------------------------------------------
  // Learning and aging: AGE_CTRL, AGE_TIME (the counters are the exact-match engine's)
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_cfg_r.enable     <= 1'b0;
      age_cfg_r.time_units <= AGE_TIME_RESET;
    end else if (i_write) begin
      if ((i_sel == SEL_AGE_CTRL) && i_wstrb[AGE_CTRL_ENABLE_BIT/8]) begin
        age_cfg_r.enable <= i_wdata[AGE_CTRL_ENABLE_BIT];
      end
      if (i_sel == SEL_AGE_TIME) begin
        age_cfg_r.time_units <= ita_strobe_merge(age_cfg_r.time_units, i_wdata, i_wstrb);
      end
    end
  end

  assign o_age_cfg = age_cfg_r;

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_rdata = '0;
    unique case (i_sel)
      SEL_PORT_CTRL: begin
        o_rdata[PORT_CTRL_ENABLE_BIT]    = port_sel_cfg_r.enable;
        o_rdata[PORT_CTRL_LEARN_BIT]     = port_sel_cfg_r.learn_enable;
        o_rdata[PORT_CTRL_MOVE_TRAP_BIT] = port_sel_cfg_r.move_trap;
      end
      SEL_PORT_VLAN:  o_rdata = DW'(port_sel_cfg_r.default_vid);
      SEL_PORT_LEARN_LIMIT: begin
        o_rdata[LEARN_COUNT_W-1:0]               = port_sel_cfg_r.learn_limit;
        o_rdata[PORT_LEARNED_LSB+:LEARN_COUNT_W] = port_sel_learned_r;
      end
      SEL_AGE_CTRL:   o_rdata[AGE_CTRL_ENABLE_BIT] = age_cfg_r.enable;
      SEL_AGE_TIME:   o_rdata = DW'(age_cfg_r.time_units);
      SEL_AGE_STATUS: o_rdata[AGE_STATUS_BUSY_BIT] = i_learn_stats.age_busy;
      // Event counters: index {address bit 5, address bits 3:2} (0x0310 is 0, 0x032C is 7).
      SEL_LEARN_EVT:  o_rdata = DW'(i_learn_stats.events[{i_port[1], i_word}]);
      default:        o_rdata = '0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (NA > (1 << PORT_IDX_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the per-port register range", NA);
  end

`ifndef SYNTHESIS
  // The file range-checks a TBL_PORT_CFG index before it starts the write.
  property p_tbl_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_tbl_write |-> (i_tbl_index < TBL_INDEX_W'(NA));
  endproperty
  a_tbl_index_range :
  assert property (p_tbl_index_range)
  else $error("%m: TBL_PORT_CFG write past the last port");

  // A TBL_PORT_CFG write is the execute step of a TBL_CMD write: no register of this block is
  // written in the same cycle.
  property p_tbl_write_cmd;
    @(posedge i_clk) disable iff (!i_rst_n) i_tbl_write |-> i_write && (i_sel == SEL_TBL_CMD);
  endproperty
  a_tbl_write_cmd :
  assert property (p_tbl_write_cmd)
  else $error("%m: TBL_PORT_CFG write outside the execute step of a TBL_CMD write");
`endif

endmodule
