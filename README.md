# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in SystemVerilog, for SmartNIC
embedded switches and enterprise switch ASICs: eight 25G MAC-client ports and a CPU port into a
512-bit core at 625 MHz, a line-rate L2-L4 header parser, exact-match MAC/VLAN forwarding with
hardware learning and aging, IPv4/IPv6 longest-prefix routing with a next-hop table, a shared
packet buffer of 64-byte cells with dynamic per-queue admission, cell-linked queues, a
three-level egress scheduler per port (strict priority, DWRR, token-bucket shapers), a
multicast replicator with flooding and mirroring, and an egress dispatcher, with an AXI4-Lite control slave for registers, tables and counters. The specification is in `doc/`
(reStructuredText, start at `doc/index.rst`).

```
  port clocks (390.625 MHz)         core clock (625 MHz)                        port clocks
 +--------+   +------------+   +--------+   +----------+   +-----------+   +----------+
 | MAC rx |-->| ingress    |-->| header |-->| buffer   |-->| queue     |-->| egress   |--> MAC tx
 | x8     |   | aggregator |   | parser |   | manager  |<->| manager   |<->| dispatch |
 | CPU inj|-->| async FIFOs|   +---+----+   | 2 banks  |   | join,     |   | cell rd, |--> CPU trap
 +--------+   | RR, packing|       |        | of cells |   | queues    |   | 64-bit,  |
              +------------+       v        +----------+   +-----^-----+   | FIFOs    |
                            +-------------+   +-------------+     |    SP/DWRR, shapers
                            | action      |<->| exact-match |     | decisions  +----------+
                            | resolver,   |   | engine,     |-----+
                            | next hops   |<->| learn, age  |   +-------------+  +------------+
                            +-------------+   +-------------+   | prefix match|  | multicast  |
                                   ^--------------------------->| IPv4 / IPv6 |  | replicator |
                                                                +-------------+  | groups,    |
                                                                                 | lists      |
                                                                                 +------------+
                                       (hand-offs from and copies to the queue manager)
            control clock (200 MHz): AXI4-Lite slave, registers, indirect table access,
            interrupt; 64-bit statistics counters with atomic snapshot (core clock)
```

## Quick start

On a machine with the tools listed in `doc/integration.rst` (Verilator 5, slang, Yosys with
read_slang, SymbiYosys, Verible, Python 3 with venv; the OpenROAD flow for `make synth` and
`make pnr`):

    make sim            # the main job: Edge-switch on mixed random traffic, prints what it measured
    .ci/run             # the tests: installs the Python packages into .venv, then
                        # make lint test elab formal, and prints the time of each stage

`make sim PCAP=<file> [PORT=<n>] [OUT=<dir>]` replays an Ethernet pcap through the block;
`make sim SCENARIO=<file.json>` sets a run up through the C driver over DPI-C (ports, learning,
aging, MAC entries with groups and mirroring, routes, next hops with their edits, multicast
groups, flooding, mirroring, scheduler and admission settings, the miss policy, egress
back-pressure and pause, and traffic from pcap files or generated mixes, routed or bridged;
schema in the integration chapter, a scenario per feature area in `dv/tests/cases/`, which are
Lab-min scenarios: `make sim CONFIG=lab_min SCENARIO=dv/tests/cases/scenario_routing.json`).
Both write each egress port's frames to `<dir>/egress_port<n>.pcap` and one JSON record per
input frame, in input order and taken from the block's own parse result and decision (with
every copy's port, queue and latency), to `<dir>/decisions.jsonl`; a scenario also writes
`counters.json`, the block's counters beside the model's. `WAVES=1` writes an FST waveform of a
window of core cycles, `WAVE_FROM` (default 0) to `WAVE_FROM + WAVE_CYCLES` (default 20,000):
`make sim WAVES=1` to `build/sim/waves.fst`. One test alone with waves, in one configuration:

    make test TESTS='^random_unicast$' CONFIG=lab_min WAVES=1 WAVE_FROM=10000 WAVE_CYCLES=3000
    gtkwave build/tests/runs/0.fst    # each run's file is named at the end of its result line

The integration chapter ("Simulation runs") has the details.
`make perf` runs the performance tests, `make synth` synthesizes and
times a configuration (`CONFIG=edge_switch` or `lab_min`) or one unit alone (`UNIT=<module>`),
`make pnr` places and routes Lab-min or one unit of it (`UNIT=<module>`) and checks the
layout, `make gate` runs the Lab-min netlist of `make synth` in Icarus out of reset from X, `make coverage` runs the suite with line and branch coverage. `make help` lists every target.

## Configurations

| Parameter            | Edge-switch (main) | Lab-min (smallest) |
|----------------------|--------------------|--------------------|
| MAC ports            | 8 x 25G            | 4 x 25G            |
| Core width           | 512 bits           | 128 bits           |
| Queues per port      | 8                  | 4                  |
| Packet buffer        | 1 MiB              | 16 KiB             |
| MAC entries / CAM    | 16K / 32           | 64 / 4             |
| IPv4 / IPv6 prefixes | 4K / 1K            | 32 / 8             |
| Next hops / groups   | 4K / 1K            | 16 / 8             |
| Capture entries      | 256                | 16                 |

Top module `ita_switch_top`, parameter `CONFIG` = `ita_pkg::ITA_CONFIG_EDGE_SWITCH` or
`ita_pkg::ITA_CONFIG_LAB_MIN`; file list `rtl/ita.f`.

## Features that work today

Each item is exercised by the tests of `make test` (see `doc/testplan.rst` for the test of each
feature); every top-level test also checks the block's parse result and decision of every
packet against the reference model.

- **Ports**: eight (four) 64-bit AXI4-Stream MAC-client ports each way with tkeep, tlast, a tuser
  error bit on ingress and a pause input on egress, each in its own clock; a 64-bit CPU inject
  and trap stream pair with 8-byte metadata headers; a 32-bit AXI4-Lite slave; one level
  interrupt.
- **Ingress aggregator**: a packet-mode asynchronous FIFO per port, packet-level round robin,
  packing at the first free 8-byte lane with shared words, a packet tag and the tuser error at
  the start of each packet, drops per reason counted in the port clock (overflow, runts,
  oversize), tkeep violations handled as errored frames, discard after a reset released in the
  middle of a frame.
- **Header parser**: the chain of per-protocol stages of the reference parser design (Ethernet,
  two VLAN tags of either TPID, two MPLS labels, IPv4 or IPv6, two IPv6 extension headers of any
  length, TCP or UDP), one shared stage interface, internal bypass for a constant latency from
  the last parse word, stage registers chosen by a mask, extractors that multiplex only the
  positions a field can occupy, one extractor per packet of a shared word (so no word is held;
  see the known issues for this difference from the requirements' hold). Output: presence
  vector, header offsets, payload offset, 5-tuple, malformed and fragmented flags. Checked
  against scapy's dissection of a corpus of frames.
- **Exact-match engine**: 16K MAC/VLAN entries (64 in Lab-min) in 4-way buckets chosen by
  CRC-32 and CRC-32C, a 32-entry (4-entry) overflow CAM, a destination and a source lookup per
  packet per cycle, inserts with a breadth-first search of up to three cuckoo moves, table
  writes in idle slots with read-after-write forwarding; hardware
  learning through a duplicate filter and a 16-entry learn queue (losses counted, interrupt),
  per-port learn enable and limit, static entries, station moves with an optional trap, and an
  aging sweeper with a configurable age time.
- **Prefix-match engine**: a pipelined multibit trie per family with one SRAM per level (IPv4,
  IPv6 up to /64), one lookup per core cycle with a fixed latency, a default route, updates by a
  hardware sequencer that commit by one pointer write, node reclamation after the pipeline
  drains; a next-hop table (port, destination MAC, VLAN and MPLS actions, drop, trap or a
  multicast group).
- **Action resolver**: CPU inject bypass, port enable, tuser-error, malformed and invalid-source
  drops, bridged forwarding on a destination hit, routing of frames to a router MAC (TTL and
  hop-limit traps, router-address and IPv4-options traps, route miss drop or trap, next-hop
  actions), same-port and disabled-port drops, traps to the CPU, destination-miss policy, one
  drop or trap reason per frame; multicast groups named by a MAC entry or a next hop, flooding
  of broadcast and unknown destinations (every enabled port but the ingress port, a flood group
  per ingress port, or per VLAN), ingress mirroring and the mirror action of MAC entries to one
  mirror port or the CPU.
- **Multicast replicator**: 1,024 (8) groups and 4,096 (64) replication-list nodes (port,
  queue, edit index), one node read per cycle, copies by reference (one stored packet, its copy
  count on the first copy, a per-copy descriptor each), all copies of a packet before the next
  packet's, ingress-port pruning per group, group changes under traffic by one entry write.
- **Buffer manager**: 1 MiB (16 KiB) of 64-byte cells in two single-port banks with their own
  free lists, the bank chosen one cycle ahead with every macro pin from a register (a write
  never goes to the bank being read), one bus word per cycle at every length, reference counts
  for copies by reference with a release port, two interleaved free chains, aborts that return
  every cell of a packet ended by an error or buffer exhaustion.
- **Queue manager and admission**: eight (four) queues per port plus the CPU trap queues as
  cell-linked lists with per-packet information by head cell, a pool of per-copy descriptors
  and a copy-enqueue port for a replicator, a prefetched second entry per queue, join of
  decisions and stored packets by tag, same-cycle enqueue and dequeue (also on a queue of one
  single-cell packet), enqueue timestamps; dynamic per-queue admission thresholds (alpha from
  1/64 to 8, guaranteed minimum, per-port, global and CPU trap limits) with their own drop
  reasons; per-queue stop and a stop-and-flush command (entries released through the buffer's
  release path, counted as `DROP_QUEUE_FLUSH`, interrupt on completion); queue state, queue
  pointers (writable while stopped), per-packet information, copy descriptors and their links
  through the table access.
- **Egress scheduler and dispatcher**: per port a strict-priority group and a DWRR group
  (quantum per queue, signed deficits charged with the dequeued length, the group's place
  among the priorities configurable), token-bucket shapers on every queue, the DWRR group and
  every port; port selection by egress FIFO credits and pause at a frame boundary; cell reads,
  conversion to 64 bits, an asynchronous FIFO into each port clock, the trap stream.
- **Packet editor**: per copy from its next-hop entry (edit index): MAC rewrite with the egress
  port's router MAC, VLAN push (TPID 0x8100 or 0x88A8, PCP, DEI, VID), pop and VID/PCP
  rewrite, MPLS push of one or two labels (TC, TTL copied or set), swap and pop, IPv4 TTL and
  IPv6 hop-limit decrement with the RFC 1624 incremental checksum, padding to 60 bytes; per
  port, the default VLAN sent untagged. A multi-stage byte rotator with a carry register per
  port realigns the words; a frame that grows or shrinks takes an extra read-port slot.
- **Control and observability**: registers (identification, configuration, per-port enable,
  default VLAN and learning, miss policy, admission, learning and aging, routing, scheduler,
  packet editor, interrupt status/enable/raw), tagged indirect read and write of the MAC,
  route, next-hop, scheduler, multicast, buffer and queue tables (cells, links, free lists,
  queue state and pointers, descriptors) while traffic runs, an immediate error for a table
  with no owner and SLVERR on a timeout; 64-bit frame and byte counters per port, per queue and per drop
  reason with atomic snapshot; queue, port and buffer watermarks, latency histograms per queue
  in the snapshot, a capture buffer (match-and-mask trigger, until-full and ring modes, counter
  freeze) and a packet tracer for injected frames (every stage's decision: aggregator, parser,
  exact and prefix match, resolver, buffer, admission, queue times, replication, editor and
  egress port), with interrupts (observability chapter).
  `sw/` has the register header generated from the SystemRDL
  description (registers and the entry layout of every table) and a small C driver (MAC table, routes and next hops with their edit fields,
  the editor's port settings, learning and aging, scheduler, counters, interrupts); the top-level tests `sw_driver`, `routing`,
  `sim_scenario`, `sched_top`, `sched_corner`, `mcast_driver`, `queue_tables` and `obs_counters`
  run its MAC, route, port, counter, interrupt, scheduler, multicast, queue and observability
  calls against the simulated block through DPI-C (its learning calls are not yet run by a
  test).
- **Technology**: every RAM behind a wrapper that maps it onto the ASAP7 macros, clock gates and
  synchronizers behind common cells; both configurations lint clean (Verilator -Wall, slang),
  elaborate in Yosys without latches, loops or undriven nets, and pass their tests apart from
  the known fails listed in the known issues.
- **Deliberate test bugs**: `make mutants` runs 30 one-line RTL faults (drawn with `shuf` across
  the units, half in control logic, `dv/mutants/mutants.tsv`), each on a copy of the tree
  against its test: 28 are killed and 2 survivors are waived with a reason, so the target passes
  (seed 1 of each test; test plan, Mutants).

## Measured results

Figures measured on this design, each with the make target that measured it. Targets are the
customer's requirements for Edge-switch. Line-rate figures use exact 25G wire pacing
(L + 24 byte-times per frame on average). `make perf` as a whole was not run in this release:
each figure names the run that measured it (the runs of `make test` are on the merged design;
the unit-testbench figures marked so were measured before the units were merged).

| Figure (Edge-switch unless noted) | Measured | Target | Met | Measured by |
|---|---|---|---|---|
| Back-to-back 64-byte frames, 8 ports, uniform unicast | 20,000 packets, 0 drops, in 42,400 core cycles | 20,000, 0 drops | yes | `make test` (`line_rate`, also in `make perf`) |
| Back-to-back 65-byte frames (the worst cell rate), 8 ports | 20,000 packets, 0 drops | 0 drops | yes | `make test` (`line_rate_65b`, also in `make perf`) |
| Every frame length 60 to 1518 bytes, 8 ports | 0 drops at the nine lengths of the suite's sample (60, 64, 65, 66, 128, 129, 192, 193, 1518); the full sweep of `make perf` was not run | 0 drops | sample only | `make test` (`line_rate_sweep`) |
| Random 60 to 200-byte frames with shared words, 8 ports | 20,000 packets, 0 drops | 0 drops | yes | `make test` (`line_rate_mixed`, also in `make perf`) |
| Parser on a shared-word backlog: holds without a same-type collision / words taken per word offered | 0 / 1.000 | 0 / 0.99 | yes | `ita_parser_tb.perf` (run by `make perf`) |
| Packets accepted per core cycle from a backlog, parser / exact match | 1.000 / 1.000 | 1 | yes | `make test` (`burst_accept`, also in `make perf`) |
| Full-stack parse latency | 8 core cycles | at most 10 | yes | `make test` (`idle_latency`, also in `make perf`) |
| Idle switch, last ingress word to first egress word | 45.6 core cycles (with the packet editor) | at most 40 | **no** | `make test` (`idle_latency`, also in `make perf`) |
| Idle switch, routed and edited frame | 66.4 core cycles (seed 1; 64.8 to 65.7 on earlier builds) | at most 40 | **no** | `make test` (`idle_latency_routed`, also in `make perf`) |
| Line rate, 64-byte routed frames with MAC rewrite, TTL and checksum | 0 drops of 20,000 | 0 | yes | `make test` (`line_rate_edited`, also in `make perf`) |
| 7-to-1 incast of 1500-byte frames: congested port idle while its queues hold data / other ports' drops | 0 cycles / 0 packets | 0 / 0 | yes | `incast_7to1` at 200 frames per port, as `make perf` runs it (`make test` sends 100) |
| DWRR byte shares against the weights, 20,000 mixed-size packets / shaper rates | 0.607 % / 0.106 % largest error (seed 1, merged design) | 2 % / 1 % | yes | `ita_sched_tb` built with `PERF=1` and run as `make perf` runs it |
| DWRR byte shares at the top level: one port's queues in mixed groups and weights, 20,821 DWRR frames of mixed sizes / shaper rate | 0.130 % / 0.054 % largest error (seed 1) | 2 % / 1 % | yes | `sched_top_perf` (top-level test, Edge-switch, run alone with `dv/top/ita_top_run.sh` as `make perf` runs it) |
| Prefix match: lookups per cycle / IPv4 / IPv6 prefixes at the first failed insert, realistic mix | 1.000 / 4,844 to 4,901 / 1,464 to 1,601 | 1 / 4,096 / 1,024 | yes | `ita_lpm_tb` built with `PERF=1` as `make perf` builds it, seeds 1 to 4 |
| MAC table fill at the first failed insert, random / sequential keys | 97.2 % / 99.7 % (lowest of seeds 1 and 7) | at least 97 % / 95 % | yes | `make test TESTS=ita_em_fill` (`ita_em_fill_tb`, `ita_em_fill_tb.seq`, also in `make perf`) |
| Hardware learning from new sources at line rate | 74.4 million stations per second, every lost learn counted (seed 1) | 50 | yes | `make test` (`learn_rate`, also in `make perf`) |
| 1-to-8 multicast of 256-byte frames at line rate from one 25G port (Edge-switch, 4,000 frames) | 0 ingress drops, 8.000 copies per packet, every copy delivered and counted | 0 drops, 8 copies | yes | `mcast_rate` (top-level test, seed 1, in `make test` and `make perf`) |
| Mixed random traffic, 3,200 frames, every header stack, faults, back-pressure | 2,496 delivered and matched, the rest dropped with their reasons; every parse result and decision equal to the model's; latency 44.4 / 185.3 / 2172.9 core cycles (min / mean / max) | checked against the model | yes | `make sim` |
| Units timed alone at 625 MHz (ASAP7, slow corner, before placement): buffer manager, queue manager, parser, exact match, prefix match | worst slack +155.8 / +35.6 / +48.3 / +80.9 / +314.5 ps in Edge-switch (queue manager with the trace tap, exact match with its breadth-first search and the tracer's destination index; exact match +215.1 ps in Lab-min) | 0 ps | yes | `make synth UNIT=<module>` |
| Egress scheduler timed alone at 625 MHz (ASAP7, slow corner, before placement), second attempt (one-hot grant and choices registered, queue index formed after the edge) | worst slack +283.0 ps in Edge-switch, +483.5 ps in Lab-min (the first attempt: -9.5 ps in Edge-switch on the merged design) | 0 ps | yes | `make synth UNIT=ita_egress_scheduler CONFIG=edge_switch`, `CONFIG=lab_min` |
| Egress dispatcher timed alone at 625 MHz and 390.625 MHz (ASAP7, slow corner, before placement) | worst slack +196.2 ps (core clock), +709.3 ps (port clocks) in Lab-min; +63.9 ps / +614.2 ps in Edge-switch | 0 ps | yes | `make synth UNIT=ita_egress_dispatcher CONFIG=lab_min`, `CONFIG=edge_switch` |
| Multicast replicator and action resolver timed alone at 625 MHz (ASAP7, slow corner, before placement) | worst slack +740.1 / +409.0 ps in Edge-switch, +765.7 / +420.5 ps in Lab-min (action resolver with its trace taps) | 0 ps | yes | `make synth UNIT=ita_replicator`, `UNIT=ita_action_resolver` |
| Packet editor and observability unit timed alone at 625 MHz (ASAP7, slow corner, before placement) | editor with its edit trace tap +420.2 ps (Edge-switch) / +315.5 ps (Lab-min); observability unit with the tracer's count of refused copies +258.3 ps in both configurations | 0 ps | yes | `make synth UNIT=ita_editor`, `UNIT=ita_observe` |
| Ingress aggregator and statistics counters timed alone at 625 MHz (ASAP7, slow corner, before placement) | worst slack +108.8 / +822.5 ps in Edge-switch, +98.8 / +826.1 ps in Lab-min | 0 ps | yes | `make synth UNIT=ita_ingress_aggregator`, `UNIT=ita_stats_counters` |
| Whole configurations at 625 MHz (ASAP7, slow corner, before placement) | Edge-switch: worst slack +98.9 ps, no negative slack in any clock, 1,404,367 cells; Lab-min: +103.0 ps, no failing endpoint, 621,432 cells | 0 ps | yes | `make synth CONFIG=edge_switch`, `CONFIG=lab_min` |
| Counters, histogram bins and watermarks equal to the model after a random run, through the C driver / trace records of traced frames of every kind equal to the model's (Edge-switch, seed 1) | 0 mismatches (550 counters, 576 bins, 82 watermarks) / 0 mismatches (60 records, every field) | 0 / 0 | yes | `obs_counters` (`+obs_per_port=16`), `obs_trace`, run alone; both figures are in `make perf`, not run as a whole |

Both configurations were synthesized and timed as a whole, before placement, and the units
above were timed alone (integration chapter, "Sign-off: synthesis"). `make pnr` places and routes Lab-min unit by unit
(the results, and the units not yet placed, are in the integration chapter, "Sign-off: place and route").

## Not built yet

A checked layout of any unit (`make pnr` runs the flow; no unit has finished it yet) and the
synthesized Lab-min netlist in one top-level test (`make gate` runs it out of reset from X in
Icarus: every control output known after reset, PASS; integration chapter, "Sign-off: gate
level").

## Known issues

Every failing test, missed target and weakness found is listed with its reason in
`doc/known_issues.rst`.
The largest: the idle-switch latency (45.6 core cycles against 40), the CI time (`.ci/run`
on a clean clone with eight cores: 1,151 s against the aim of 600 s), and no checked layout
(`make pnr`) in this release.

## Repository

| Folder  | Contents |
|---------|----------|
| `rtl/`  | one folder per unit, the shared package `rtl/pkg`, common cells `rtl/common`, `.f` lists |
| `dv/`   | agents, reference model, scoreboard, tests, unit testbenches, formal proofs, test list |
| `doc/`  | architecture, interfaces, unit microarchitecture, registers, integration, test plan |
| `syn/`  | SDC, OpenROAD flow settings for ASAP7, synthesis and timing scripts |
| `lint/` | Verilator waivers (each with its reason), slang and Verible options, Yosys elaboration |
| `sw/`   | SystemRDL register description, generated C header, small C driver |
