# SymbiYosys proof of ita_buffer_rel_jobs, the free walker's release job queue: reservations
# counted as the reference-count pipeline's rules say, entries plus reservations within SLOTS,
# no job pushed while the queue is full, the FIFO's flags in step with its count. This bounds
# the walker's release jobs by construction; the properties are the ITA_FORMAL_REL_JOBS section
# of the module. Tasks: 8 slots (the walker's) and 3 (not a power of two).
[tasks]
s8
s3

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
s8: read_slang -DITA_FORMAL_REL_JOBS --top ita_buffer_rel_jobs -G SLOTS=8 -f sources.f
s3: read_slang -DITA_FORMAL_REL_JOBS --top ita_buffer_rel_jobs -G SLOTS=3 -f sources.f
prep -top ita_buffer_rel_jobs

[files]
rtl/pkg/ita_pkg.sv
rtl/common/ita_ram_pkg.sv
rtl/common/ita_skid_buffer.sv
rtl/common/ita_ram_1r1w.sv
rtl/common/ita_fifo_sync.sv
rtl/buffer/ita_buffer_pkg.sv
rtl/buffer/ita_buffer_rel_jobs.sv

[file sources.f]
ita_pkg.sv
ita_ram_pkg.sv
ita_skid_buffer.sv
ita_ram_1r1w.sv
ita_fifo_sync.sv
ita_buffer_pkg.sv
ita_buffer_rel_jobs.sv
