`verilator_config
// Coverage builds (make coverage): the line and branch coverage that make coverage checks is the
// RTL's (rtl/), so the testbench's own code (dv/: environment, models, tests, benches) gets no
// line or branch counters; its covergroups and cover properties keep theirs. Passed before the
// sources (a file rule applies to the files read after it).
coverage_off -file "dv/*"
