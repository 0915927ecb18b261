// Top-level testbench file list, paths relative to the repository root.
-f rtl/ita.f
+incdir+dv/env
+incdir+dv/agents
+incdir+dv/model
+incdir+dv/top
dv/env/ita_axis_knobs_pkg.sv
dv/env/ita_axis_if.sv
dv/env/ita_axil_if.sv
dv/env/ita_tb_ctl_if.sv
dv/agents/ita_reg_addr_pkg.sv
dv/env/ita_env_pkg.sv
dv/env/ita_parser_probe.sv
dv/env/ita_em_probe.sv
dv/env/ita_acl_probe.sv
dv/env/ita_resolver_probe.sv
dv/env/ita_queue_probe.sv
dv/env/ita_copy_ts_check.sv
dv/env/ita_ingress_words_check.sv
dv/env/ita_adm_check.sv
dv/env/ita_em_write_probe.sv
dv/env/ita_desc_probe.sv
dv/env/ita_rep_probe.sv
dv/env/ita_obs_qm_probe.sv
dv/env/ita_obs_bus_probe.sv
dv/env/ita_obs_evt_probe.sv
dv/env/ita_sched_probe.sv
dv/env/ita_pause_probe.sv
dv/env/ita_edit_slot_probe.sv
dv/env/ita_edit_tail_probe.sv
dv/env/ita_egress_deq_probe.sv
dv/buffer/ita_buffer_own_pkg.sv
dv/buffer/ita_buffer_own_chk.sv
dv/buffer/ita_buffer_own_chk_bind.sv
dv/top/ita_top_tests_pkg.sv
dv/parser/ita_parser_checker.sv
dv/parser/ita_parser_bind.sv
dv/top/ita_tbl_late_rsp.sv
dv/top/ita_tbl_owner_stall.sv
dv/top/ita_tb_binds.sv
dv/top/ita_tb_top.sv
