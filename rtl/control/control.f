rtl/control/ita_ctrl_pkg.sv
rtl/control/ita_ctrl_axil_rspq.sv
rtl/control/ita_ctrl_axil_slave.sv
rtl/control/ita_ctrl_l3_regs.sv
rtl/control/ita_ctrl_qm_regs.sv
rtl/control/ita_ctrl_mcast_regs.sv
rtl/control/ita_ctrl_edit_regs.sv
rtl/control/ita_ctrl_parse_regs.sv
rtl/control/ita_ctrl_vlan_regs.sv
rtl/control/ita_ctrl_hash_regs.sv
rtl/control/ita_ctrl_acl_regs.sv
rtl/control/ita_ctrl_port_regs.sv
rtl/control/ita_ctrl_tbl_regs.sv
rtl/control/ita_ctrl_fast_regs.sv
rtl/control/ita_ctrl_irq_regs.sv
rtl/control/ita_ctrl_regfile.sv
rtl/control/ita_ctrl_tbl_engine.sv
rtl/control/ita_ctrl.sv
