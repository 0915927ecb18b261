rtl/parser/ita_parse_pkg.sv
rtl/parser/ita_parse_in_buf.sv
rtl/parser/ita_parse_issue.sv
rtl/parser/ita_parse_getbyte.sv
rtl/parser/ita_parse_eth.sv
rtl/parser/ita_parse_vlan.sv
rtl/parser/ita_parse_mpls.sv
rtl/parser/ita_parse_l3.sv
rtl/parser/ita_parse_ext.sv
rtl/parser/ita_parse_l4.sv
rtl/parser/ita_parse_stage.sv
rtl/parser/ita_parse_opt_reg.sv
rtl/parser/ita_parse_slot_reg.sv
rtl/parser/ita_parse_cksum.sv
rtl/parser/ita_parse_result_queue.sv
rtl/parser/ita_parser.sv
