rtl/replicator/ita_rep_pkg.sv
rtl/replicator/ita_rep_tables.sv
rtl/replicator/ita_rep_walk.sv
rtl/replicator/ita_rep_emit.sv
rtl/replicator/ita_replicator.sv
