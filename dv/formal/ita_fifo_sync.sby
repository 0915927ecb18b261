# SymbiYosys proofs of ita_fifo_sync with flop storage (no push when full, no pop when empty as
# input rules; count, flags, order of the entries): the properties are the FORMAL section of
# the cell. Tasks: depth 4 (a power of two), 5 (not one), 8 with almost-full at 6.
# The RAM-backed storage (an array over 4,096 bits) is checked by the unit testbench only.
[tasks]
d4
d5
d8

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
d4: read_slang -DFORMAL --top ita_fifo_sync -G DEPTH=4 -G WIDTH=3 -f sources.f
d5: read_slang -DFORMAL --top ita_fifo_sync -G DEPTH=5 -G WIDTH=3 -f sources.f
d8: read_slang -DFORMAL --top ita_fifo_sync -G DEPTH=8 -G WIDTH=4 -G ALMOST_FULL=6 -f sources.f
prep -top ita_fifo_sync

[files]
rtl/common/ita_ram_pkg.sv
rtl/common/ita_skid_buffer.sv
rtl/common/ita_ram_1r1w.sv
rtl/common/ita_fifo_sync.sv

[file sources.f]
ita_ram_pkg.sv
ita_skid_buffer.sv
ita_ram_1r1w.sv
ita_fifo_sync.sv
