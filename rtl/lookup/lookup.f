rtl/lookup/ita_em_pkg.sv
rtl/lookup/ita_em_hash.sv
rtl/lookup/ita_em_buckets.sv
rtl/lookup/ita_em_cam.sv
rtl/lookup/ita_em_hitbits.sv
rtl/lookup/ita_em_place.sv
rtl/lookup/ita_em_search.sv
rtl/lookup/ita_em_op_in.sv
rtl/lookup/ita_em_learn_rules.sv
rtl/lookup/ita_em_ctrl.sv
rtl/lookup/ita_em_learn_in.sv
rtl/lookup/ita_em_age.sv
rtl/lookup/ita_em_learn_stats.sv
rtl/lookup/ita_exact_match.sv
rtl/lookup/ita_lpm_pkg.sv
rtl/lookup/ita_lpm_level.sv
rtl/lookup/ita_lpm_alloc.sv
rtl/lookup/ita_lpm_update_req.sv
rtl/lookup/ita_lpm_update_mem.sv
rtl/lookup/ita_lpm_update_node.sv
rtl/lookup/ita_lpm_update_range.sv
rtl/lookup/ita_lpm_update_result.sv
rtl/lookup/ita_lpm_update_reclaim.sv
rtl/lookup/ita_lpm_update_swap.sv
rtl/lookup/ita_lpm_update_seq.sv
rtl/lookup/ita_lpm_update.sv
rtl/lookup/ita_lpm_trie.sv
rtl/lookup/ita_lpm.sv
