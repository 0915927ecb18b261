# SymbiYosys proofs of ita_credit_counter (count within 0..MAX, o_available flag, count equal
# to MAX minus the credits held): the properties are the FORMAL section of the cell.
# Tasks: MAX of 1, of 7 (all codes of the width used) and of 5.
[tasks]
max1
max7
max5

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
max1: read_slang -DFORMAL --top ita_credit_counter -G MAX=1 ita_credit_counter.sv
max7: read_slang -DFORMAL --top ita_credit_counter -G MAX=7 ita_credit_counter.sv
max5: read_slang -DFORMAL --top ita_credit_counter -G MAX=5 ita_credit_counter.sv
prep -top ita_credit_counter

[files]
rtl/common/ita_credit_counter.sv
