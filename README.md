# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in SystemVerilog, for SmartNIC
embedded switches and enterprise switch ASICs: eight 25G MAC-client ports and a CPU port into a
512-bit core at 625 MHz, a line-rate L2-L4 header parser, exact-match MAC/VLAN forwarding, a
shared packet buffer of 64-byte cells, per-port queues and an egress dispatcher, with an
AXI4-Lite control slave for registers, tables and counters. The specification is in `doc/`
(reStructuredText, start at `doc/index.rst`).

```
  port clocks (390.625 MHz)         core clock (625 MHz)                        port clocks
 +--------+   +------------+   +--------+   +----------+   +-----------+   +----------+
 | MAC rx |-->| ingress    |-->| header |-->| buffer   |-->| queue     |-->| egress   |--> MAC tx
 | x8     |   | aggregator |   | parser |   | manager  |<->| manager   |<->| dispatch |
 | CPU inj|-->| async FIFOs|   +---+----+   | 2 banks  |   | join,     |   | cell rd, |--> CPU trap
 +--------+   | RR, packing|       |        | of cells |   | queues    |   | 64-bit,  |
              +------------+       v        +----------+   +-----^-----+   | FIFOs    |
                            +-------------+   +-------------+     |         +----------+
                            | action      |<->| exact-match |-----+ decisions
                            | resolver    |   | engine      |
                            +-------------+   +-------------+
            control clock (200 MHz): AXI4-Lite slave, registers, indirect table access,
            interrupt; 64-bit statistics counters with atomic snapshot (core clock)
```

## Quick start

On a machine with the tools listed in `doc/integration.rst` (Verilator 5, slang, Yosys with
read_slang, SymbiYosys, Verible, Python 3 with venv; the OpenROAD flow for `make synth`):

    make sim            # the main job: Edge-switch on mixed random traffic, prints what it measured
    .ci/run             # the tests: installs the Python packages into .venv, then
                        # make lint test elab formal

`make sim PCAP=<file> [PORT=<n>] [OUT=<dir>]` replays an Ethernet pcap through the block
(scapy from `.venv`, made by `.ci/run`, or `PYTHON=<python with scapy>`) and writes each egress
port's frames to `<dir>/egress_port<n>.pcap` and one JSON decision record per input frame to
`<dir>/decisions.jsonl`. `make perf` runs the performance tests, `make synth` synthesizes and
times a configuration (`CONFIG=edge_switch` or `lab_min`) with the OpenROAD flow.

`make help` lists every target.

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
`ita_pkg::ITA_CONFIG_LAB_MIN`; file list `rtl/ita.f`. The prefix-match, next-hop, multicast and
capture sizes are fixed in the configuration records; the units that use them are not built
yet (see "Not built yet").

## Features that work today

Each item is exercised by the tests of `make test` (see `doc/testplan.rst` for the test of each
feature).

- **Ports**: eight (four) 64-bit AXI4-Stream MAC-client ports each way with tkeep, tlast, a tuser
  error bit on ingress and a pause input on egress, each in its own clock; a 64-bit CPU inject
  and trap stream pair with 8-byte metadata headers; a 32-bit AXI4-Lite slave; one level
  interrupt.
- **Ingress aggregator**: a packet-mode asynchronous FIFO per port, packet-level round robin,
  packing at the first free 8-byte lane with shared words, whole-packet drops with their
  reasons on overflow, runts and oversize frames, tuser errors carried to the buffer for abort.
- **Header parser**: the chain of per-protocol stages of the reference parser design (Ethernet,
  two VLAN tags of either TPID, two MPLS labels, IPv4 or IPv6, two IPv6 extension headers, TCP
  or UDP), one shared stage interface, internal bypass for a constant latency, stage registers
  chosen by a mask, extractors that multiplex only the positions a field can occupy, and the
  one-cycle hold of a same-type collision. Output: presence vector, header offsets, payload
  offset, 5-tuple, malformed and fragmented flags. Checked against scapy's dissection of a
  corpus of 344 frames.
- **Exact-match engine**: 16K MAC/VLAN entries (64 in Lab-min) in 4-way buckets chosen by
  CRC-32 and CRC-32C, a 32-entry (4-entry) overflow CAM, a destination and a source lookup per
  packet per cycle on one-port RAMs, hit bits in their own memory, table writes in idle slots
  with read-after-write forwarding, inserts with bounded moves between the two buckets.
- **Action resolver**: CPU inject bypass, port enable, malformed and invalid-source drops,
  forward on a destination hit, same-port and disabled-port drops, trap to the CPU for entries
  of the CPU port, destination-miss policy (drop or trap), drop and trap reason codes.
- **Buffer manager**: 1 MiB (16 KiB) of 64-byte cells in two single-port banks with their own
  free lists (a write always goes to the bank that is not being read), per-packet reference
  counts, aborts that return every cell of a packet ended by an error, an overflow or buffer
  exhaustion, free-cell status.
- **Queue manager**: eight (four) queues per port plus the CPU trap queue as linked descriptor
  lists with head, tail and length, forwarding of same-cycle enqueue and dequeue (also on a
  queue of one packet), an enqueue timestamp on every packet, one enqueue and one dequeue per
  cycle.
- **Egress dispatcher**: port selection by egress FIFO credits and pause (pause at a frame
  boundary), strict priority over a port's queues, cell reads, conversion to 64 bits, an
  asynchronous FIFO into each port clock that never runs dry inside a frame, the trap stream
  with its metadata.
- **Control and observability**: registers (identification, configuration, per-port enable and
  default VLAN, miss policy, limits, interrupt status/enable/raw), indirect read and write of
  the MAC table (insert, delete, search, read and write by index), hit bits, port
  configuration and counters while traffic runs, a timeout that ends an access with SLVERR;
  64-bit frame and byte counters per port, per queue and per drop reason with atomic snapshot. `sw/` has the register header generated from the
  SystemRDL description and a small C driver, which the top-level test `sw_driver` runs
  against the simulated block through DPI-C.
- **Technology**: every RAM behind a wrapper that maps it onto the ASAP7 macros (836 macros in
  Edge-switch, 119 in Lab-min), clock gates and synchronizers behind common cells; both
  configurations lint clean (Verilator -Wall, slang), elaborate in Yosys without latches,
  loops or undriven nets, and pass their tests.

Built, but not yet exercised by a test of the suite: the per-port cell limit, the table access
to buffer cells, cell links, free lists, queue state and descriptors, and hardware learning
(tested in the exact-match unit testbench only).

## Measured results

Figures measured on this design, each with the make target that measured it. Targets are the
customer's requirements for Edge-switch.

| Figure (Edge-switch unless noted) | Measured | Target | Target met | Measured by |
|---|---|---|---|---|
| Back-to-back 64-byte frames, 8 ports, uniform unicast | 20,000 packets, 0 drops | 20,000, 0 drops | yes | `make perf` (`line_rate`) |
| Packets accepted per core cycle from a backlog, parser / exact match | 1.000 / 1.000 | 1 | yes | `make perf` (`burst_accept`) |
| Full-stack parse latency | 9 core cycles | at most 10 | yes | `make perf` (`idle_latency`) |
| Idle switch, last ingress word to first egress word | 42.4 core cycles | at most 40 | **no** | `make perf` (`idle_latency`) |
| MAC table fill at the first failed insert, random keys | 95.0 % (Lab-min 95.6 % and 98.5 %) | at least 90 % | yes | `make perf`, `make test` (`ita_em_fill_tb`, seeds 1 and 7) |
| Mixed random traffic, 3,200 frames, every header stack, faults, back-pressure | 2,496 delivered and matched, the rest dropped with their reasons; latency 41.1 / 172.1 / 2198.5 core cycles (min / mean / max) | checked against the model | yes | `make sim` |
| Lab-min synthesis at 625 MHz (ASAP7, slow corner, before placement) | 319,747 cells, 65,005 um2 (with macros); core clock worst slack -231.1 ps, 281 failing endpoints; port, CPU and control clocks met | 0 ps slack | **no** | `make synth CONFIG=lab_min` |
| Edge-switch synthesis at 625 MHz (ASAP7, slow corner, before placement) | 638,341 cells, 683,568 um2 (with macros); core clock worst slack -6,087 ps, failing endpoints in the queue and buffer managers only; port, CPU and control clocks met | 0 ps slack | **no** | `make synth` |

Not measured yet (their units are not built): 7-to-1 incast, DWRR shares within 2 %, line-rate
1-to-8 multicast.

## Not built yet

Prefix-match engine, next-hop table, multicast replicator and flooding, packet editor, aging
sweeper (hardware learning is built and tested in the exact-match unit testbench, not yet
enabled by a top-level test), dynamic admission thresholds, the three-level scheduler (DWRR
and shapers), queue watermarks and latency histograms, capture buffer and packet tracer. The
performance targets that depend on them (7-to-1 incast, DWRR shares, 1-to-8 multicast) are not
measured. `make pnr`, `make coverage` and `make mutants` are not implemented yet and fail with
a message.

## Known issues

Every failing test, missed target and weakness found is listed with its reason in
`doc/known_issues.rst`.

## Repository

| Folder  | Contents |
|---------|----------|
| `rtl/`  | one folder per unit, the shared package `rtl/pkg`, common cells `rtl/common`, `.f` lists |
| `dv/`   | agents, reference model, scoreboard, tests, unit testbenches, formal proofs, test list |
| `doc/`  | architecture, interfaces, unit microarchitecture, registers, integration, test plan |
| `syn/`  | SDC, OpenROAD flow settings for ASAP7, synthesis and timing scripts |
| `lint/` | Verilator waivers (each with its reason), slang and Verible options, Yosys elaboration |
| `sw/`   | SystemRDL register description, generated C header, small C driver |
