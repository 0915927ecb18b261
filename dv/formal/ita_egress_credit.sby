# SymbiYosys proofs of ita_egress_credit, the egress FIFO credit of one dispatcher port: the
# count equals the slots issued minus the slots ended, stays within the reader's context
# depth, and outside a drop interval never exceeds the FIFO's free entries. The properties and
# the input rules (assumptions) are the FORMAL section of the module.
# Tasks: the shipped FIFO of 8 entries with 8 contexts; 4 entries with 6 contexts.
[tasks]
d8
d4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
d8: read_slang -DFORMAL --top ita_egress_credit -G FIFO_DEPTH=8 -G CTX_DEPTH=8 ita_egress_credit.sv
d4: read_slang -DFORMAL --top ita_egress_credit -G FIFO_DEPTH=4 -G CTX_DEPTH=6 ita_egress_credit.sv
prep -top ita_egress_credit

[files]
rtl/egress/ita_egress_credit.sv
