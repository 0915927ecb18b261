// ita_em_fill_tb: unit testbench file list, paths relative to the repository root.
-f rtl/common.f
rtl/pkg/ita_pkg.sv
-f rtl/lookup/lookup.f
dv/common_cells/ita_cc_tb_pkg.sv
dv/lookup/ita_em_fill_tb.sv
