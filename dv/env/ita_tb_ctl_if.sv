// ita_tb_ctl_if: the testbench's clock and reset control, seen by the classes.
// The testbench module generates every clock from the knobs here: core_run stops the core
// clock (used to back up the ingress FIFOs for the burst measurement), and the *_rst_n
// signals are driven by the test through the environment. core_cycle counts rising core-clock
// edges since time zero; ts_origin is the core cycle of the last core-reset release, the
// origin of the block's timestamp counter as far as the testbench can tell.
`timescale 1ps / 1ps
interface ita_tb_ctl_if (
    input logic core_clk,  // core clock
    input logic ctrl_clk   // control clock
);
  logic   core_run;
  logic   core_rst_n;
  logic   ctrl_rst_n;
  logic   port_rst_n;
  logic   cpu_rst_n;
  longint core_cycle;

  clocking core_cb @(posedge core_clk);
    default input #1step;
    input core_cycle;
  endclocking
endinterface
