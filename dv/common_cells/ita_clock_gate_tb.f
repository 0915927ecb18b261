// ita_clock_gate_tb: unit testbench file list, paths relative to the repository root.
-f rtl/common.f
dv/common_cells/ita_cc_tb_pkg.sv
dv/common_cells/ita_clock_gate_tb.sv
