// ita_ctrl_tb_pkg: the classes of the control testbench (ita_ctrl_tb), one per file, included
// in dependency order, with the constants of the register reference and the control unit
// chapter that they share, and the generated register table (ita_reg_table.svh). Errors and
// the verdict: ita_ub of the unit-bench package (ita_ub_pkg).
package ita_ctrl_tb_pkg;
  import ita_pkg::*;
  import ita_ub_pkg::*;

  import "DPI-C" function void ita_tb_exit(int code);

  localparam int unsigned TBL_TIMEOUT = 4096;  // core cycles, register reference
  localparam int unsigned CTRL_TIMEOUT = 8192;  // control cycles, control unit chapter
  localparam int unsigned CTRL_HALF_PS = 2500;  // 200 MHz
  localparam int unsigned CORE_HALF_PS = 800;  // 625 MHz
  localparam int unsigned CORE_PHASE_PS = 1237;
  localparam int unsigned WATCHDOG_CYCLES = CTRL_TIMEOUT + 2000;
  localparam int unsigned MODEL_MAC_CAP = 6;  // places the responder's INSERT may use
  localparam ita_table_e SILENT_TABLE = TBL_NEXTHOP;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register addresses (interfaces chapter, "Register and table-access layouts").
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CFG_PORTS = 16'h0008;
  localparam logic [15:0] A_CFG_BUFFER = 16'h000C;
  localparam logic [15:0] A_CFG_MAC = 16'h0010;
  localparam logic [15:0] A_CFG_ROUTES = 16'h0014;
  localparam logic [15:0] A_CFG_TABLES = 16'h0018;
  localparam logic [15:0] A_CFG_CAPTURE = 16'h001C;
  localparam logic [15:0] A_SCRATCH = 16'h0020;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0100;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] A_IRQ_RAW = 16'h0108;
  localparam logic [15:0] A_MISS_POLICY = 16'h0200;
  localparam logic [15:0] A_FREE_CELLS = 16'h0204;
  localparam logic [15:0] A_PORT_CELL_LIMIT = 16'h0208;
  localparam logic [15:0] A_AGE_CTRL = 16'h0300;
  localparam logic [15:0] A_AGE_TIME = 16'h0304;
  localparam logic [15:0] A_AGE_STATUS = 16'h0308;
  localparam logic [15:0] A_LEARN_NEW = 16'h0310;  // first of eight event counters
  localparam logic [15:0] A_AGE_SWEEPS = 16'h032C;  // last of them
  localparam logic [15:0] A_PORT_BASE = 16'h0400;
  localparam logic [15:0] A_TBL_CMD = 16'h0800;
  localparam logic [15:0] A_TBL_INDEX = 16'h0804;
  localparam logic [15:0] A_TBL_WDATA0 = 16'h0810;
  localparam logic [15:0] A_TBL_RDATA0 = 16'h0820;
  localparam logic [15:0] A_TBL_STATUS = 16'h0830;
  localparam logic [15:0] A_TBL_RESULT_INDEX = 16'h0834;
  localparam logic [15:0] A_SNAP_CTRL = 16'h0900;
  localparam logic [31:0] ID_VALUE = 32'h4954_4153;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned IRQ_TIMEOUT = 0;
  localparam int unsigned IRQ_INSERT_FAIL = 1;
  localparam int unsigned IRQ_INGRESS_OVERFLOW = 2;
  localparam int unsigned IRQ_BUFFER_EXHAUSTED = 3;
  localparam int unsigned IRQ_SNAP_DONE = 4;
  localparam int unsigned IRQ_LEARN_LOST = 5;
  localparam int unsigned IRQ_W = 11;  // interrupt bits 0 .. 10 of the register reference


  `include "ita_reg_table.svh"
  `include "ita_ctrl_axil_drv.sv"
  `include "ita_ctrl_reg_model.sv"
  `include "ita_ctrl_tbl_resp.sv"
  `include "ita_ctrl_env.sv"
  `include "ita_ctrl_phase.sv"
  `include "ita_ctrl_phase_reset_values.sv"
  `include "ita_ctrl_phase_access_types.sv"
  `include "ita_ctrl_phase_unmapped.sv"
  `include "ita_ctrl_phase_free_cells.sv"
  `include "ita_ctrl_phase_tables.sv"
  `include "ita_ctrl_phase_busy_status.sv"
  `include "ita_ctrl_phase_late_response.sv"
  `include "ita_ctrl_phase_concurrent.sv"
  `include "ita_ctrl_phase_irq.sv"
  `include "ita_ctrl_phase_snapshot.sv"
  `include "ita_ctrl_phase_clock_stop.sv"
  `include "ita_ctrl_phase_go_while_busy.sv"
  `include "ita_ctrl_phase_core_reset.sv"
  `include "ita_ctrl_test.sv"
endpackage
