// ita_cdc_bus_tb: unit testbench file list, paths relative to the repository root.
-f rtl/common.f
dv/common_cells/ita_cc_tb_pkg.sv
dv/common_cells/ita_cdc_bus_tb.sv
