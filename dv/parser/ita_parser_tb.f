// Header-parser unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/parser/parser.f
dv/parser/ita_parser_checker.sv
dv/parser/ita_parser_bind.sv
dv/common/ita_ub_pkg.sv
dv/common/ita_ub_clock.sv
dv/parser/ita_parser_tb.sv
dv/env/ita_tb_exit.c
