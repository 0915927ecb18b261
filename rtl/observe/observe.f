rtl/observe/ita_stats_pkg.sv
rtl/observe/ita_obs_pkg.sv
rtl/observe/ita_stats_bank.sv
rtl/observe/ita_stats_counters.sv
rtl/observe/ita_obs_tbl_port.sv
rtl/observe/ita_obs_sum_tree.sv
rtl/observe/ita_obs_watermark.sv
rtl/observe/ita_obs_age.sv
rtl/observe/ita_obs_hist.sv
rtl/observe/ita_obs_cap_stage.sv
rtl/observe/ita_obs_cap_match.sv
rtl/observe/ita_obs_capture.sv
rtl/observe/ita_obs_tracer.sv
rtl/observe/ita_obs_regs.sv
rtl/observe/ita_observe.sv
