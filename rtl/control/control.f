rtl/control/ita_ctrl_pkg.sv
rtl/control/ita_ctrl_axil_tracker.sv
rtl/control/ita_ctrl_axil_slave.sv
rtl/control/ita_ctrl_l3_regs.sv
rtl/control/ita_ctrl_qm_regs.sv
rtl/control/ita_ctrl_regfile.sv
rtl/control/ita_ctrl_tbl_engine.sv
rtl/control/ita_ctrl.sv
