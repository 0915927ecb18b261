# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in SystemVerilog, for SmartNIC
embedded switches and enterprise switch ASICs: eight 25G MAC-client ports and a CPU port into a
512-bit core at 625 MHz, a line-rate L2-L4 header parser, exact-match MAC/VLAN forwarding with
hardware learning and aging, 802.1Q bridging with a VLAN table, a ternary ACL, IPv4/IPv6
longest-prefix routing with a next-hop table, a shared
packet buffer of 64-byte cells with dynamic per-queue admission, cell-linked queues, a
three-level egress scheduler per port (strict priority, DWRR, token-bucket shapers), a
multicast replicator with flooding and mirroring, and an egress dispatcher with a packet
editor, with an AXI4-Lite control slave for registers, tables and counters. The specification
is in `doc/`
(reStructuredText, start at `doc/index.rst`; `make doc` builds it as HTML with Sphinx, every
warning an error, and `make lint` runs that build).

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
                            | next hops,  |<->| learn, age  |   +-------------+  +------------+
                            | VLAN table  |<--| ternary ACL |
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
    .ci/run             # the tests: installs the Python packages into .venv, then runs the
                        # stages lint, test (the suite in the coverage build), elab,
                        # coverage, formal and mutants, and prints each stage's time and
                        # CPU seconds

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
layout, `make gate` runs the Lab-min netlist of `make synth` in Icarus: out of reset from X, then a top-level test through the ports (AXI4-Lite set-up, frames and counters against scapy's cases; both pass on the final tree's netlist, 808,601 cells), `make coverage` runs the suite with line and branch coverage. `make help` lists every target.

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
  oversize) and carried into the core clock through a held-bus common cell
  (`ita_cdc_bus`; the bytes of an oversize frame saturate at 2047 at any length), tkeep
  violations handled as errored frames, discard after a reset released
  in the middle of a frame; a frame cut on the core bus by a port reset leaves no learn, no
  hit bit and no ACL count (the action resolver commits them after each packet's end) and is
  counted once as a drop.
- **Header parser**: the chain of per-protocol stages of the reference parser design (Ethernet,
  two VLAN tags of either TPID, two MPLS labels, IPv4 or IPv6, two IPv6 extension headers of any
  length, TCP or UDP), one shared stage interface, internal bypass for a constant latency from
  the last parse word, stage registers chosen by a mask, extractors that multiplex only the
  positions a field can occupy, one extractor per packet of a shared word where the lane rules
  let a word carry two packets' same header, one elsewhere (so no word is held; see the known
  issues for this difference from the requirements' hold). Output: presence vector, header
  offsets, payload offset, 5-tuple, malformed and fragmented flags, a parse-depth flag and the
  IPv4 header checksum verdict. A frame past the parse depth (a third tag, label or extension
  header, or a header past 128 bytes) is bridged on its L2 header, and trapped or dropped by
  `PARSE_CTRL` when routed; malformed checks include UDP length, TCP data offset and IPv6
  extension lengths against the IP payload. Checked against scapy's dissection of a corpus of
  frames.
- **Exact-match engine**: 16K MAC/VLAN entries (64 in Lab-min) in 4-way buckets chosen by
  CRC-32 and CRC-32C, a 32-entry (4-entry) overflow CAM, a destination and a source lookup per
  packet per cycle, inserts with a breadth-first search of up to three cuckoo moves, table
  writes in idle slots with read-after-write forwarding; hardware
  learning through a duplicate filter and a 16-entry learn queue (losses counted, interrupt),
  per-port learn enable and limit, static entries, station moves with an optional trap, and an
  aging sweeper with a configurable age time.
- **Prefix-match engine**: a pipelined multibit trie per family with one SRAM per level (IPv4,
  IPv6 up to /64), one lookup per core cycle with a fixed latency, a default route, updates by a
  hardware sequencer (one entry write per granted memory cycle, free nodes kept empty, the
  longest insert or delete 887 core cycles at Edge-switch and 1,742 at Lab-min in `ita_lpm_tb`,
  within the 4,096-cycle table timeout), every update committed by one pointer write: new
  leaves in place, an internal prefix's range through a spare node per level and a second bank
  of the root and the short table, swapped in and back after the pipeline drains, so a lookup
  never sees a half-written route; every level sized from a worst-case bound, so the
  configured counts fit in any distribution (17.98 Mbit at Edge-switch); a next-hop table (port, destination MAC, VLAN and MPLS actions, drop, trap or a
  multicast group).
- **Action resolver**: CPU inject bypass (a pipeline injection naming a port past the CPU port
  dropped as from a disabled port, counted under the CPU port), port enable, tuser-error,
  malformed and invalid-source
  drops, bridged forwarding on a destination hit, routing of frames to a router MAC (TTL and
  hop-limit traps, router-address and IPv4-options traps, route miss drop or trap, next-hop
  actions), same-port and disabled-port drops, traps to the CPU, destination-miss policy, one
  drop or trap reason per frame; multicast groups named by a MAC entry or a next hop, flooding
  of broadcast and unknown destinations (every enabled port but the ingress port, a flood group
  per ingress port, or the VLAN's members), ingress mirroring and the mirror action of MAC entries to one
  mirror port or the CPU.
- **802.1Q bridging**: a VLAN table of 4,096 (16) VLANs (member set, untagged set, learning
  enable), read beside the exact match with no added cycle: ingress filtering
  (`DROP_VLAN_FILTER`), per-VLAN learning, flooding inside the VLAN's members, and every
  bridged, flooded or replicated copy tagged or untagged per egress port by the packet editor;
  `VLAN_CTRL`, `TBL_VLAN`, driver calls.
- **Ternary ACL**: 512 rules on the IPv4 key or 256 on the IPv6 key (16 / 8), one lookup per
  core cycle in five cycles beside the exact and prefix lookups (no added cycle), key chunks
  indexing memories of rule bit vectors ANDed and priority-encoded (Edge-switch; up to 64 rules,
  Lab-min, a direct compare of every rule's value and mask), eight L4 port range
  checkers, actions permit, deny (`DROP_ACL_DENY`), trap (`TRAP_ACL`), mirror and egress queue
  through 16 action profiles, the DSCP rewrite of a forward's copies by the packet editor
  (ECN kept, IPv4 checksum by RFC 1624), rule writes atomic for lookups, 64-bit frame and byte
  hit counters per rule, the matched rule and its action in the packet trace record;
  `TBL_ACL_RULE`, `TBL_ACL_COUNTER`, driver calls.
- **ECMP**: a CRC-32 flow hash per frame (IP 5-tuple, ingress port and VLAN, or the MAC
  addresses, VLAN and EtherType; seed, field select, symmetric option; `HASH_SEED`,
  `HASH_FIELDS`, `HASH_CTRL`), 512 (4) ECMP groups of up to 16 (4) members named by an
  `NH_GROUP` next hop with the ECMP bit, 64 (16) buckets per group with failover to the next
  enabled member (disabling a member moves only its buckets), `DROP_GROUP_EMPTY`;
  `TBL_ECMP_GROUP`, `TBL_ECMP_BUCKET`, read with the next-hop table (the member choice is
  registered: one cycle on the routed path); driver
  calls `ita_hash_config`, `ita_ecmp_member_write`, `ita_ecmp_bucket_write`. The packet trace records each frame's
  flow hash, the ECMP group and the chosen member (or none), trace record words 0 and 5.
- **Link aggregation**: 8 (2) groups of up to 8 (4) member ports, 32 (16) buckets per group on
  hash bits 16 and up with the ECMP failover; a destination port of a MAC entry, a next hop or
  an ECMP member that is a member port stands for its group's chosen member; floods send one
  copy per group and none back to the ingress group; station moves compare groups;
  `LAG_MEMBER_DISABLE` (one write takes a member out, only its buckets move), `TBL_LAG_GROUP`,
  `TBL_LAG_BUCKET`, with no cycle added at the merges; driver calls `ita_lag_member_write`,
  `ita_lag_bucket_write`, `ita_lag_member_disable`. The packet trace records the LAG group of the deciding rule's
  destination port and its chosen member (or none). One copy per group of a multicast group's
  list is not built.
- **Multicast replicator**: 1,024 (8) groups and 9,216 (64) replication-list nodes, so that
  every group can hold every port at once (port,
  queue, edit index), one node read per cycle, copies by reference (one stored packet, its copy
  count on the first copy, a per-copy descriptor each), all copies of a packet before the next
  packet's, ingress-port pruning per group, group changes under traffic by one entry write.
- **Buffer manager**: 1 MiB (16 KiB) of 64-byte cells in two single-port banks with their own
  free lists, the bank chosen one cycle ahead with every macro pin from a register (a write
  never goes to the bank being read), one bus word per cycle at every length, reference counts
  for copies by reference with a release port, two interleaved free chains, aborts that return
  every cell of a packet ended by an error or buffer exhaustion; a release that frees a
  packet on its own takes a credited slot of the free walker's release job queue, so that a
  flush of a deep queue cannot overflow its done queue (proved with SymbiYosys).
- **Queue manager and admission**: eight (four) queues per port plus the CPU trap queues as
  cell-linked lists with per-packet information by head cell, a pool of per-copy descriptors
  and a copy-enqueue port for a replicator, a prefetched second entry per queue, join of
  decisions and stored packets by tag, same-cycle enqueue and dequeue (also on a queue of one
  single-cell packet), enqueue timestamps (each multicast copy its own); dynamic per-queue
  admission thresholds (alpha from 1/64 to 8, guaranteed minimum, per-port, global and CPU trap
  limits) with their own drop reasons, for cells and, alike, for copy descriptors
  (`ADM_DESC_*`, `DROP_COPY_ADMISSION`); per-queue stop and a stop-and-flush command (entries released through the buffer's
  release path, counted as `DROP_QUEUE_FLUSH`, interrupt on completion); queue state, queue
  pointers (writable while stopped), per-packet information, copy descriptors and their links
  through the table access; copy-descriptor exhaustion and recovery while the egress dequeues
  (`mcast_desc_exhaustion`).
- **Egress scheduler and dispatcher**: per port a strict-priority group and a DWRR group
  (quantum per queue, signed deficits charged with the dequeued length, a queue that empties
  keeping min(deficit - charge, 0) as the DRR definition gives, the group's place among the
  priorities configurable), token-bucket shapers on every queue, the DWRR group and
  every port; port selection by egress FIFO credits and pause at a frame boundary; cell reads,
  conversion to 64 bits, an asynchronous FIFO into each port clock, the trap stream. A core
  reset under traffic keeps each egress stream's beat on offer until it is taken and ends the
  frame in flight with one closing beat (eight zero bytes, `tlast`); every frame after the
  reset leaves whole. A port reset drops the frames in that port's egress path (each still
  reported done and counted as sent); every frame dequeued after it leaves whole
  (`egress_port_reset_tail`).
- **Packet editor**: per copy from its next-hop entry (edit index): MAC rewrite with the egress
  port's router MAC, VLAN push (TPID 0x8100 or 0x88A8, PCP, DEI, VID), pop and VID/PCP
  rewrite, MPLS push of one or two labels (TC, TTL copied or set), swap (the label's TTL only)
  and pop (the pipe or uniform TTL model of RFC 3443 by ``EDIT_CTRL``), IPv4 TTL and IPv6
  hop-limit decrement with the RFC 1624 incremental checksum,
  padding to 60 bytes; per port, the default VLAN sent untagged; bridged copies tagged or
  untagged by the VLAN table; the ternary ACL's DSCP rewrite (IPv4 TOS or IPv6 traffic class,
  checksum updated). A multi-stage byte rotator with a carry register per port realigns the
  words; a frame takes an extra read-port slot only when its last output word needs one; one
  output register per port drives that port's egress FIFO.
- **Control and observability**: registers (identification, configuration, per-port enable,
  default VLAN and learning, miss policy, admission, learning and aging, routing, scheduler,
  packet editor, interrupt status/enable/raw), tagged indirect read and write of the MAC,
  route, next-hop, scheduler, multicast, buffer and queue tables (cells, links, free lists,
  queue state and pointers, descriptors) while traffic runs, every writable table written and
  read back by index (`tbl_write_all`, no traffic), a leaked cell returned to its free
  list (a free cell refused) and a stopped queue's counts written, an immediate error for a table
  with no owner and SLVERR on a timeout, each table owner tracked apart, and a timed-out access
  aborted in its owner (`TBL_OP_ABORT`), which is then ready for the next one; up to eight
  reads and eight writes in flight on the AXI4-Lite slave, answered in order; fast reads (a whole table row per read, an index that
  advances by itself, `FAST_*`) and a read-only window onto the counter snapshot
  (0x8000-0xDFFF); a control-clock reset that drops the answers the core side still holds, and
  SLVERR at once for an access during a core reset; 64-bit frame and byte counters per port,
  per queue and per drop reason with atomic snapshot, each row written or cleared by index while
  traffic runs; queue, port and buffer watermarks (set by index), latency histograms per queue
  in the snapshot (live bins written by index), a capture buffer (match-and-mask trigger, until-full and ring modes, counter
  freeze) and a packet tracer for injected frames (every stage's decision: aggregator, parser,
  exact and prefix match, resolver (with the flow hash and the ECMP and LAG groups and chosen
  members), buffer, admission, queue times, replication, editor and
  egress port; its stage hits guarded against packet-tag wrap), latency histograms and trace
  latencies saturating at their top bin, with interrupts (observability chapter).
  `sw/` has the register header generated from the SystemRDL
  description (registers, the entry layout of every table and the codes of the enumerations
  software reads, checked against the RTL package by the generator) and a small C driver (MAC
  table, routes and next hops with their edit fields, the editor's port settings and MPLS TTL
  model, VLAN table, ACL rules, profiles, control and hit counters, learning and aging, scheduler, counters through the fast path,
  interrupts; table status returned by name); the top-level tests `sw_driver`, `routing`,
  `sim_scenario`, `sched_top`, `sched_corner`, `mcast_driver`, `queue_tables`, `obs_counters`,
  `edit` and `acl_driver` run its MAC, route, port, editor, counter, interrupt, scheduler,
  multicast, queue, observability and ACL calls against the simulated block through DPI-C (its learning calls are
  not yet run by a test).
- **Technology**: every RAM behind a wrapper that maps it onto the ASAP7 macros, clock gates and
  synchronizers behind common cells (the RAM wrappers' assertions off in their callers' reset,
  through reset inputs that drive no logic); both configurations lint clean (Verilator -Wall, slang),
  elaborate in Yosys without latches, loops, undriven nets or an array reset through memory
  write ports (which synthesis would keep only in the flops' data logic), and pass their tests
  apart from the known fails listed in the known issues; `gate_xreset_fifo` (in `make test`)
  runs the dual-clock FIFO synthesized onto the ASAP7 cells from unknown values in Icarus.
- **Deliberate test bugs**: `make mutants` runs 30 one-line RTL faults (drawn once with `shuf`
  over every unit, one control and one data line in each of 15 units, `dv/mutants/draw.sh`,
  `dv/mutants/mutants.tsv`), each on a copy of the tree against its test (test plan,
  Mutants); it is a stage of `.ci/run`: 29 of 30 killed in the last `.ci/run`, one row waived
  with its reason.
- **CI**: `.ci/run` of this tree (commit 412f403) on a clean clone: exit 0 in 1,771 s on eight
  cores, 519 runs (516 passing, 3 listed known fails), RTL coverage 98.7 % of lines and 98.6 %
  of branches, every cover bin hit or excluded with a reason, 11,471 CPU seconds in all (the aim
  is about 10,000: a miss on this machine, in the known issues).

## Measured results

Figures measured on this design, each with the make target that measured it. Targets are the
customer's requirements for Edge-switch (and, for figures of the issues' own, the figure named).
Line-rate figures use exact 25G wire pacing (L + 24 byte-times per frame on average). `make perf`
as a whole was not run in this release: each figure names the run that measured it. Rows
marked "previous release" were measured on the previous release's RTL and were not measured
again in this release outside the suite's runs.

| Figure (Edge-switch unless noted) | Measured | Target | Met | Measured by |
|---|---|---|---|---|
| Back-to-back 64-byte frames, 8 ports, uniform unicast | 20,000 packets, 0 drops | 20,000, 0 drops | yes | `make test` (`line_rate`, also in `make perf`) |
| Back-to-back 65-byte frames (the worst cell rate), 8 ports | 20,000 packets, 0 drops | 0 drops | yes | `make test` (`line_rate_65b`, also in `make perf`) |
| Every frame length 60 to 1518 bytes, 8 ports | 0 drops at the nine lengths of the suite's sample (60, 64, 65, 66, 128, 129, 192, 193, 1518); the full sweep of `make perf` was not run | 0 drops | sample only | `make test` (`line_rate_sweep`) |
| Random 60 to 200-byte frames with shared words, 8 ports | 20,000 packets, 0 drops | 0 drops | yes | `make test` (`line_rate_mixed`, also in `make perf`) |
| Packets accepted per core cycle over a whole backlog, parser / exact match | 0.968 / 0.968 (the aggregator offers no word in about 3 % of the cycles; the parser never stalls) | 1 | **no** | `make test` (`burst_accept`, known fail, also in `make perf`) |
| Full-stack parse latency | 7 core cycles | at most 10 | yes | `make test` (`idle_latency`, also in `make perf`) |
| Idle switch, last ingress word to first egress word, bridged: 60 and 64-byte frames / 65 to 640 / 1024 / 1518 bytes (worst of 14 sizes, 16 to 24 frames each) | 39.2 / 43.3 to 44.9 / 51.3 / 59.3 core cycles | at most 40 | yes / **no** / **no** / **no** | `make test` (`idle_latency`, known fail; also in `make perf`) |
| Idle switch, routed and edited IPv4 frame: 60 and 64 bytes / 65 to 1518 bytes | 70.5 / 74.4 to 75.3 core cycles | at most 40 | **no** / **no** | `make test` (`idle_latency_routed`, known fail; also in `make perf`) |
| Line rate, 64-byte routed frames with MAC rewrite, TTL and checksum | 0 drops of 20,000 | 0 | yes | `make test` (`line_rate_edited`, also in `make perf`) |
| 7-to-1 incast of 1500-byte frames: congested port idle while the scoreboard holds its frames / other ports' drops | 0 cycles / 0 packets (100 frames per port) | 0 / 0 | yes | `make test` (`incast_7to1`; `make perf` sends 200) |
| DWRR byte shares against the weights / shaper rates | 0.607 % / 0.106 % largest error (previous release) | 2 % / 1 % | yes | `ita_sched_tb` with `PERF=1` as `make perf` runs it |
| DWRR byte shares at the top level, from the egress monitors' bytes, weight 1 included | not measured in this release (0.130 % on the previous release without weight 1) | 2 % | not measured | `sched_top_perf` (`make perf`) |
| Prefix match: lookups per cycle; IPv4 / IPv6 prefixes at the first refused insert, realistic mix (worst of seeds 1 to 4) | 1.000; 6,902 / 2,048 (none refused) | 1; 4,096 / 1,024 | yes | `ita_lpm_tb` with `PERF=1` (`make perf`) |
| Prefix match, clustered sets: consecutive /24s / host routes four per /24 / /64s in one /48 (worst of seeds 1 to 4) | 7,918 / 7,921 / 2,048 (none refused) | 4,096 / 4,096 / 1,024 | yes | `ita_lpm_tb` with `PERF=1` (`make perf`) |
| Prefix match: longest insert or delete with lookups in every other cycle | 657 core cycles before the pointer-swap commit of internal prefixes (`make perf`, not run since); with it 887 (the short table's /1, `ita_lpm_tb.edge` `+short`, `make test`) | at most 1,024 | yes | `ita_lpm_tb` with `PERF=1` (`make perf`); `make test` (`ita_lpm_tb.edge`) |
| MAC table fill at the first failed insert, random / sequential keys | 97.2 % / 99.7 % (previous release) | at least 97 % / 95 % | yes | `make test TESTS=ita_em_fill` |
| Hardware learning from new sources at line rate | 74.4 million stations per second (previous release) | 50 | yes | `make test` (`learn_rate`) |
| 1-to-8 multicast of 256-byte frames at line rate from one port, every copy's enqueue timestamp checked | 0 ingress drops, 8.000 copies per packet, 32,000 timestamps | 0 drops, 8 copies | yes | `make test` (`mcast_rate`, seed 1) |
| 1-to-8 multicast with one port paused and its copy-descriptor limit at 300 | 0 copies lost on the seven other ports; 300 held and 2,700 refused as predicted | 0 | yes | `make test` (`mcast_paused_port`) |
| Stop-and-flush of deep queues under traffic, three rounds of 670 frames of 1,500 bytes | 2,010 frames flushed; free cells, copy descriptors and admission usage back at reset | exact | yes | `make test` (`flush_deep_queue`) |
| 802.1Q: 64-byte tagged frames leaving untagged / untagged frames of every length from 60 to 200 bytes leaving tagged, at wire rate | 0 drops of 20,000 / 0 drops at all 141 lengths, 2,000 frames each | 0 / 0 | yes | `make perf` forms of `line_rate_vlan_untag` and `line_rate_vlan_tag_sweep` (`line_rate_64b_vlan_untag_drops`, `line_rate_vlan_tag_sweep_worst_drops`), run through `dv/top/ita_top_run.sh` with their `make perf` plusargs; `make test` runs short forms |
| Ternary ACL: lookups per cycle from a backlog / drops at line rate with every rule in use / matched rules against the model | 1.000 / 0 of 20,000 / 0 | 1 / 0 / 0 | yes | `make test` (`acl_line_rate`, `acl`, seed 1) |
| ECMP: 64-byte frames routed through an 8-member group at line rate, drops / bytes per member against one eighth over random flows | 0 / 1.74 % largest error | 0 / at most 5 % | yes | `make test` (`line_rate_ecmp`, also in `make perf`) |
| Link aggregation: bytes per member of an 8-port group against one eighth over random flows / flows of the other members moved when one member is disabled under traffic | 2.26 % largest error / 0 | at most 5 % / 0 | yes | `make test` (`line_rate_lag`, `lag`; also in `make perf`) |
| Control-clock cycles per 64-bit counter read through the driver, every counter of a snapshot | 5.62 (Lab-min 5.29) | at most 12 | yes | `make test` (`counter_read`) |
| Units timed alone at 625 MHz (ASAP7, slow corner, before placement), Edge-switch / Lab-min | buffer manager +313.3 / +380.7 ps (the free list's late pop); prefix match +236.3 / +309.7 (with the pointer-swap commit); ternary ACL +434.0 / +527.1 (Lab-min: the direct compare, 46,473 cells); VLAN table +885.6 / +852.8; action resolver +199.0 / +230.6 (with the load-balancing trace tap; the exact-match response input with the unit's 480 ps input delay); flow hash +772.8 / not run; ECMP groups alone (`ita_lb_select`) +692.8 / +783.1; LAG groups (`ita_lag_select`) +448.4 / +744.0 (with the trace map); replicator +708.2 / +669.8; egress scheduler +272.3 / +485.3; observability +258.3 / +251.4 (whole, with the table writes); ingress aggregator +278.5 / +338.0 (with the dual-clock FIFO's fetch); control unit +169.0 / +201.4 (its logic unchanged since; 200 MHz side +858.2); statistics counters +276.5 / +239.7 (with the table writes); histogram +562.8 / +564.1; watermarks +396.7 / +476.5; parser +189.0 / +269.9 (the L4 room registered before the last stage's decoders; the word step taken off the word index where an extractor's position is late; its L4 fields leave at 736.8 / 717.7 ps, integration chapter, "Timing between units"); queue manager +189.8 / +208.0 (with the count write and the AND-OR pick; the reference-set offer without a copy's admission, the trap a third admission candidate); packet editor +180.8 / +287.4 (stage T and the output registers in `ita_edit_out`); egress dispatcher +244.4 / +274.4 (the reader's arrival port from its delay line of the grants; worst paths in the egress scheduler / the FIFO credit into the read arbitration); egress reader +313.3 / +423.9; exact match +283.5 / +270.3 (learn input registered); edit record +229.9 / +219.9 | 0 ps (design margin 160 ps) | yes; below the margin where under +160 | `make synth UNIT=<module> CONFIG=edge_switch`, `CONFIG=lab_min` |
| Queue manager timed alone at 625 MHz | +189.8 ps Edge-switch, +208.0 ps Lab-min | 0 ps (design margin 160 ps) | yes | `make synth UNIT=ita_queue_manager CONFIG=edge_switch`, `CONFIG=lab_min` |
| Whole configurations at 625 MHz (before placement) | Edge-switch +143.5 ps, 1,882,996 cells (tree of commit 9b75e46, not run on the final tree); Lab-min +151.6 ps, 808,601 cells (the final tree) | 0 ps; Lab-min at most 300,000 cells | slack yes (both below the 160 ps margin); Lab-min size no | `make synth CONFIG=edge_switch`, `CONFIG=lab_min` |
| Counters, histogram bins and watermarks equal to the model after a random run / trace records equal to the model's | 0 / 0 mismatches (previous release) | 0 / 0 | yes | `obs_counters`, `obs_trace` (in `make test` and `make perf`) |

The units were timed alone on their own branches before the merge; the merged units were not timed
again. `make pnr` places and routes Lab-min unit by unit (integration chapter, "Sign-off: place and
route"): of this release's units the multicast replicator passes (0 DRC, every net routed, WC
+696.2 / +89.6 ps and BC +939.2 / +20.9 ps setup / hold), the action resolver (on its RTL before
the load-balancing trace tap) with hold checked at its ports (interface delays taken from a
register's clock arrival; 0 DRC, every net routed, WC +91.1 / +48.7 ps and BC +587.5 / +26.9 ps),
and the control unit on its final RTL with hold checked at its ports (34,570 cells, 0 DRC, every
net routed, WC +110.4 / +56.5 ps and BC +634.6 / +24.9 ps). The ternary ACL passes on its final RTL
with hold checked at its ports (48,361 cells, 0 DRC, every net routed, WC +254.9 / +39.0 ps and BC
+749.6 / +20.1 ps). The modules of this release's egress-stream, AXI4-Lite and ingress repairs pass
alone on the final RTL with hold checked at their ports (the egress stream transmitter, MAC and CPU
variants, the ingress port receiver, MAC and CPU, the AXI4-Lite slave: 0 DRC, every net routed,
worst WC setup +79.9 ps, worst hold +23.1 ps at BC), and so do the egress reader and the buffer
manager's free list, changed for timing (WC +167.5 and +456.9 ps setup), and the packet editor
(WC +39.3 ps setup, a thin margin). The ingress aggregator laid out whole on the final RTL
(59,203 cells) routes with 0 DRC but fails: WC setup -130.4 ps on input paths only (the
streams' `tkeep`, which the unit SDC times against the core clock, and the core reset input),
BC hold -8.7 ps on one path; the other whole units of those modules have no layout on this
RTL.

## Not built yet

Release 1.0 is not declared: the misses of the known issues remain. Not built: a checked
layout of every unit of this release's RTL as a whole (the multicast replicator, the action
resolver, the ternary ACL and the control unit pass, and the modules of this release's repairs alone; integration
chapter); Lab-min within 300,000 cells; a compressed trie node that would shrink the
prefix-match memory; an idle latency within 40 cycles for frames of more than 64 bytes and for
routed frames; counters per group member, and one copy per LAG group of a multicast group's
list.

## Known issues

Every failing test, missed target, feature not built and weakness found is listed, a line and
a reason each, in `doc/known_issues.rst`. The largest: the idle-switch latency of every frame
of two or more core words (43.3 to 59.3 core cycles bridged, 74.4 to 75.3 routed, against 40;
only 60 and 64-byte bridged frames meet it), the prefix-match memory for its worst-case capacity, Lab-min's size after synthesis, and no
checked layout of most units as a whole.

## Repository

| Folder  | Contents |
|---------|----------|
| `rtl/`  | one folder per unit, the shared package `rtl/pkg`, common cells `rtl/common`, `.f` lists |
| `dv/`   | agents, reference model, scoreboard, tests, unit testbenches, formal proofs, test list |
| `doc/`  | architecture, interfaces, unit microarchitecture, registers, integration, test plan |
| `syn/`  | SDC, OpenROAD flow settings for ASAP7, synthesis and timing scripts |
| `lint/` | Verilator waivers (each with its reason), slang and Verible options, Yosys elaboration |
| `sw/`   | SystemRDL register description, generated C header, small C driver |
