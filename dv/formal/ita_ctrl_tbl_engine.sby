# SymbiYosys proof of the table-access engine's request rule (ita_ctrl_tbl_engine): at most
# one request outstanding on the table-access bus, a timed-out one included, against the bus's
# own count of outstanding requests; the stale flag and the held request consistent with it.
# The properties are the FORMAL section of the engine; the same rule runs as concurrent
# assertions in Verilator (a_req_one_outstanding, a_out_state).
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ita_ctrl_tbl_engine ita_pkg.sv ita_ctrl_pkg.sv ita_ctrl_tbl_engine.sv
prep -top ita_ctrl_tbl_engine

[files]
rtl/pkg/ita_pkg.sv
rtl/control/ita_ctrl_pkg.sv
rtl/control/ita_ctrl_tbl_engine.sv
