# SymbiYosys proof of the table-access engine's request rule (ita_ctrl_tbl_engine): at most
# one request outstanding at each owner, a timed-out one included, against the bus's own record
# of the request outstanding at each owner; the owners' stale flags and tags, the held request
# and the access's owner consistent with it. The properties are the FORMAL section of the
# engine; the same rule runs as concurrent assertions in Verilator (a_req_one_outstanding,
# a_stale_outstanding, a_out_state).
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
