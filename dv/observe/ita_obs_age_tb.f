// Age tracker unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
rtl/acl/ita_acl_pkg.sv
rtl/observe/ita_obs_pkg.sv
rtl/observe/ita_obs_age.sv
-CFLAGS -O2
dv/observe/ita_obs_age_tb.sv
dv/env/ita_tb_exit.c
