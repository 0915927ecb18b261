// ita_tb_ctl_if: the testbench's clock and reset control, seen by the classes.
// The testbench module generates every clock from the knobs here: core_run stops the core
// clock (used to back up the ingress FIFOs for the burst measurement), and the *_rst_n
// signals are driven by the test through the environment. core_cycle counts rising core-clock
// edges since time zero; ts_origin is the core cycle of the last core-reset release, the
// origin of the block's timestamp counter as far as the testbench can tell.
// The tbl_* signals make one table response late (ita_tbl_late_rsp): the test sets
// tbl_hold_table and tbl_hold_owner and raises tbl_hold; the testbench reports the held
// access's tag, the late answer's tag and cycles, the control unit's state when it saw it, the
// requests on the bus before and after it, and any other response that the hold hid.
// The stall_* signals make the owner of one table silent (ita_tbl_owner_stall).
// port_rst_one_n holds the reset of single MAC ports (bit p: port p, both its streams), ANDed
// with port_rst_n (egress_port_reset_tail); every bit is high unless a test lowers it.
`timescale 1ps / 1ps
interface ita_tb_ctl_if (
    input logic core_clk,  // core clock
    input logic ctrl_clk   // control clock
);
  logic          core_run;
  logic          port_run;  // clear: the MAC and CPU stream clocks stop (idle block only)
  logic          core_rst_n;
  logic          ctrl_rst_n;
  logic          port_rst_n;
  logic   [15:0] port_rst_one_n;  // per MAC port, ANDed with port_rst_n
  logic          cpu_rst_n;
  longint        core_cycle;
  // Late table response: set by the test.
  logic          tbl_hold;
  logic          tbl_hold_owner;  // 1: hold the owner's grant (TBL_NEXTHOP), 0: its response
  logic   [ 4:0] tbl_hold_table;
  // Late table response: reported by the testbench.
  logic          tbl_held;  // the owner's response to the held request has been kept
  logic          tbl_late_given;  // the kept response has been given to the control unit
  logic   [ 3:0] tbl_held_tag;  // tag of the held access
  logic   [ 3:0] tbl_late_tag;  // tag of the late answer
  longint        tbl_held_cycle;  // core cycle of the owner's answer
  longint        tbl_late_cycle;  // core cycle in which the control unit saw it
  logic          tbl_late_waiting;  // the control unit was waiting for an access at that cycle
  logic   [ 3:0] tbl_late_wait_tag;  // the tag of the last request it had sent
  logic          tbl_late_held;  // it held the next access's request at that cycle
  int            tbl_early_req;  // requests on the bus after the held one, before the answer
  int            tbl_abort_n;  // abort pulses with the held tag meanwhile (not in tbl_early_req)
  longint        tbl_abort_cycle;  // core cycle of the first
  logic          tbl_next_seen;  // a request on the bus after the late answer
  logic   [ 3:0] tbl_next_tag;  // its tag
  longint        tbl_next_cycle;  // its core cycle
  int            tbl_hidden_other;  // other responses hidden by the hold (must stay 0)
  // Silent table owner (ita_tbl_owner_stall): set by the test.
  logic          stall_on;  // the owner of stall_table is silent
  logic   [ 4:0] stall_table;  // ita_table_e of the silent access
  // Silent table owner: reported by the testbench.
  logic          stall_req_seen;  // the stalled request to stall_table went out
  logic   [ 3:0] stall_tag;  // its tag
  longint        stall_req_cycle;  // its core cycle
  int            stall_abort_n;  // abort pulses with its tag
  longint        stall_abort_cycle;  // core cycle of the first
  int            stall_rsp_n;  // the owner's responses with its tag
  logic   [ 2:0] stall_rsp_status;  // status of the first
  longint        stall_rsp_cycle;  // its core cycle

  clocking core_cb @(posedge core_clk);
    default input #1step;
    input core_cycle;
  endclocking
endinterface
