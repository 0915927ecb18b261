# SymbiYosys proofs of ita_rr_arbiter (one-hot grant, grant only to requesters, held offers,
# packet hold, fairness bound of N - 1 packets): the properties are the FORMAL section of the
# cell. Tasks: four requesters without and with packet hold, three with packet hold.
[tasks]
n4
n4_packet
n3_packet

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
n4: read_slang -DFORMAL --top ita_rr_arbiter -G N=4 -G HOLD_FOR_PACKET=0 ita_onehot_to_idx.sv ita_rr_pick.sv ita_rr_arbiter.sv
n4_packet: read_slang -DFORMAL --top ita_rr_arbiter -G N=4 -G HOLD_FOR_PACKET=1 ita_onehot_to_idx.sv ita_rr_pick.sv ita_rr_arbiter.sv
n3_packet: read_slang -DFORMAL --top ita_rr_arbiter -G N=3 -G HOLD_FOR_PACKET=1 ita_onehot_to_idx.sv ita_rr_pick.sv ita_rr_arbiter.sv
prep -top ita_rr_arbiter

[files]
rtl/common/ita_onehot_to_idx.sv
rtl/common/ita_rr_pick.sv
rtl/common/ita_rr_arbiter.sv
