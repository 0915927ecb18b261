// ita_ctrl_tb_pkg: the classes of the control testbench (ita_ctrl_tb), one per file, included
// in dependency order, with the constants of the register reference and the control unit
// chapter that they share (the register addresses are those of ita_reg_addr_pkg, shared with
// the top-level environment), and the generated register table (ita_reg_table.svh). Errors
// and the verdict: ita_ub of the unit-bench package (ita_ub_pkg).
package ita_ctrl_tb_pkg;
  import ita_pkg::*;
  import ita_ub_pkg::*;
  import ita_reg_addr_pkg::*;

  import "DPI-C" function void ita_tb_exit(int code);

  localparam int unsigned TBL_TIMEOUT = 4096;  // core cycles, register reference
  localparam int unsigned CTRL_TIMEOUT = 8192;  // control cycles, control unit chapter
  localparam int unsigned CTRL_HALF_PS = 2500;  // 200 MHz
  localparam int unsigned CORE_HALF_PS = 800;  // 625 MHz
  localparam int unsigned CORE_PHASE_PS = 1237;
  localparam int unsigned WATCHDOG_CYCLES = CTRL_TIMEOUT + 2000;
  // The access watchdog's default limit (ita_ctrl_axil_drv), control cycles: above the
  // table-access timeout (TBL_TIMEOUT core cycles, 1,311 control cycles at 625 MHz) with margin,
  // below the control-side timeout, so that an access the control unit answers by its own
  // timeout where the phase expects none fails at once.
  localparam int unsigned ACCESS_CYCLES = 2048;
  // The whole test's limit (cycle watchdog), control cycles: over four times the longest
  // passing run seen (122,643 control cycles: Edge-switch, seeds 1 and 2; Lab-min 114,041),
  // so that a fault that keeps each access short but never ends the test fails within seconds,
  // well inside the wall-clock limit of dv/run_tests.sh.
  localparam longint unsigned TEST_CYCLES = 500_000;
  localparam int unsigned MODEL_MAC_CAP = 6;  // places the responder's INSERT may use
  localparam ita_table_e SILENT_TABLE = TBL_NEXTHOP;
  // The bench's TBL_OWNED: every defined table but two, whose owners are absent (the capture
  // unit's tracer and the link-aggregation buckets), and its TBL_ABORTABLE: the VLAN and prefix
  // tables (control unit chapter, "Indirect table access", "Request tracking per owner").
  localparam logic [31:0] BENCH_OWNED = 32'h07FF_FFFF & ~(32'h1 << TBL_TRACE)
      & ~(32'h1 << TBL_LAG_BUCKET);
  localparam logic [31:0] BENCH_ABORTABLE = (32'h1 << TBL_VLAN) | (32'h1 << TBL_ROUTE_V4)
      | (32'h1 << TBL_ROUTE_V6);
  // Latency bounds of the control unit chapter ("Latency"): a plain register access about 12 to
  // 14 control cycles from ARVALID, taken here as at most PLAIN_READ_CYCLES from the address
  // handshake; a row read about 15 core cycles more besides its owner's latency, taken as at
  // most ROW_EXTRA_CORE.
  localparam int unsigned PLAIN_READ_CYCLES = 16;
  localparam int unsigned ROW_EXTRA_CORE = 19;
  localparam logic [31:0] ID_VALUE = 32'h4954_4153;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned IRQ_TIMEOUT = 0;
  localparam int unsigned IRQ_INSERT_FAIL = 1;
  localparam int unsigned IRQ_INGRESS_OVERFLOW = 2;
  localparam int unsigned IRQ_BUFFER_EXHAUSTED = 3;
  localparam int unsigned IRQ_SNAP_DONE = 4;
  localparam int unsigned IRQ_LEARN_LOST = 5;
  localparam int unsigned IRQ_OBS_LSB = 6;  // capture trigger, capture done, trace done
  localparam int unsigned IRQ_FLUSH = 10;
  localparam int unsigned IRQ_W = 11;  // interrupt bits 0 .. 10 of the register reference


  `include "ita_reg_table.svh"
  `include "ita_ctrl_axil_drv.sv"
  `include "ita_ctrl_axil_pipe.sv"
  `include "ita_ctrl_reg_model.sv"
  `include "ita_ctrl_tbl_resp.sv"
  typedef class ita_ctrl_fast_model;
  `include "ita_ctrl_env.sv"
  `include "ita_ctrl_fast_model.sv"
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
  `include "ita_ctrl_phase_status.sv"
  `include "ita_ctrl_phase_snapshot.sv"
  `include "ita_ctrl_phase_freeze.sv"
  `include "ita_ctrl_phase_clock_stop.sv"
  `include "ita_ctrl_phase_go_while_busy.sv"
  `include "ita_ctrl_phase_core_reset.sv"
  `include "ita_ctrl_phase_fast.sv"
  `include "ita_ctrl_phase_window.sv"
  `include "ita_ctrl_phase_inflight.sv"
  `include "ita_ctrl_phase_fast_miss.sv"
  `include "ita_ctrl_test.sv"
endpackage
