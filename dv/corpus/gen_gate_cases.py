#!/usr/bin/env python3
"""The top-level test of the synthesized Lab-min netlist (make gate, dv/gate/ita_gate_top_tb.sv):
its register set-up, its frames and the frames and counters it must see, built with scapy.

Writes dv/tests/cases/gate_top_lab.hex. Every register address and field position comes from
the register description sw/ita_regs.rdl, elaborated with the Lab-min parameters as
sw/ita_reg_gen.py does (the map that software's header is generated from); the table and
operation codes come from the driver's header sw/ita_driver.h. The set-up follows the
integration chapter's bring-up and the driver's table access (TBL_INDEX, TBL_WDATA, TBL_CMD
with go, then TBL_STATUS): a static MAC entry (VLAN 1) for a station on every MAC port and one
on the CPU port; port 3 sends its default VLAN untagged (EDIT_PORT); broadcasts flood
(FLOOD_CTRL); the router MAC of ports 0 and 2; after the IPv6 route and next-hop tables' clear
sweeps (L3_STATUS), next hop 1 (forward to port 2 with a new destination MAC), the route
2001:db8:2::/48 to it and IPv6 routing on (the IPv6 table's sweep ends long before the IPv4
table's, which would hold a gate-level run for some 6,000 more core cycles); the multicast and
ACL tables ready before the first frame.

Frames enter every MAC port and the CPU inject port (its 8-byte ita_inject_hdr_t first:
bypass to a port and queue, or through the pipeline as the CPU port). The expected frames
follow the action resolver chapter's priority rules and the packet editor chapter's edit
rules, built as scapy layers from the input's dissection, never by the design or the
reference model: bridged frames unchanged, a frame to the untagging port without its VLAN 1
tag, a routed IPv6 frame with the next hop's destination MAC, the egress port's router MAC and
its hop limit - 1, broadcast copies on every other MAC port, traps (destination miss, a
destination on the CPU port, hop limit 1) on the CPU trap stream
after their ita_trap_hdr_t (its enqueue timestamp, bytes 4 to 6, is not compared); drops
(same port, no route) send nothing. Then the counters of every port and of the drop reasons
used, read through the fast table read path (FAST_CTRL, FAST_INDEX, FAST_RDATA: the low 32 bits
of each), and the free cells, the admission usage and the overflow and exhaustion interrupt
bits back at their idle values.

Usage: gen_gate_cases.py [--out FILE]   write the cases
       gen_gate_cases.py --check [FILE]  regenerate and fail (exit 1) if FILE differs
"""

import os
import re
import socket
import struct
import sys

from scapy.all import IP, UDP, Dot1Q, Ether, IPv6, Raw, conf  # pylint: disable=no-name-in-module

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "sw"))
import ita_corpus_file  # noqa: E402  pylint: disable=wrong-import-position
import ita_reg_gen  # noqa: E402  pylint: disable=wrong-import-position

from systemrdl.node import RegNode  # noqa: E402  pylint: disable=wrong-import-position

conf.verb = 0

DEFAULT_OUT = "dv/tests/cases/gate_top_lab.hex"
CONFIG = "lab_min"
FRAME_MIN = 60
DEFAULT_VID = 1
BCAST = "ff:ff:ff:ff:ff:ff"
ETYPE_L2 = 0x88B5
# Core cycles the bench waits for every expected frame of a traffic phase.
TRAFFIC_TIMEOUT = 6000
# Reads of a status register before a poll fails.
MAX_POLLS = 2000
CELL_BYTES = 64
# Counter indices (interfaces chapter, "Register and table-access layouts"): port p's counter k
# is p * 8 + k; drop reason r's frames and bytes are 0x800 + 2 r and 0x800 + 2 r + 1.
PORT_RX, PORT_TX, PORT_DROP = 0, 2, 4
DROP_REASON_BASE = 0x800
# Trap header bytes not compared: the enqueue timestamp, bits 55:32.
TRAP_TS_FIRST, TRAP_TS_COUNT = 4, 3


class RegMap:
    """Register addresses and fields of one configuration from sw/ita_regs.rdl, table layouts
    from its ita_tables map, table and operation codes from sw/ita_driver.h."""

    def __init__(self, config):
        params = [p for name, _, p in ita_reg_gen.CONFIGS if name == config][0]
        self.params = params
        self.regs = {}
        for node in ita_reg_gen.elaborate(params).descendants(unroll=True):
            if isinstance(node, RegNode):
                self.regs[node.get_path().split(".", 1)[1]] = node
        self.tables = {}
        for node in ita_reg_gen.elaborate({}, top="ita_tables").descendants(unroll=True):
            if isinstance(node, RegNode):
                self.tables[node.get_path().split(".", 1)[1]] = node
        with open(os.path.join(ROOT, "sw", "ita_driver.h"), encoding="ascii") as handle:
            header = handle.read()
        self.codes = dict((m.group(1), int(m.group(2)))
                          for m in re.finditer(r"\b(ITA_(?:TBL|OP)_[A-Z0-9_]+) = (\d+)", header))

    def addr(self, reg):
        return self.regs[reg].absolute_address

    @staticmethod
    def _pack(node, values):
        word = 0
        fields = {f.inst_name: f for f in node.fields()}
        for name, value in values.items():
            field = fields[name]
            width = field.msb - field.lsb + 1
            assert 0 <= value < (1 << width), (node.get_path(), name, value)
            word |= value << field.lsb
        return word

    def value(self, reg, **fields):
        return self._pack(self.regs[reg], fields)

    def mask(self, reg, *names):
        return self._pack(self.regs[reg], {
            f.inst_name: (1 << (f.msb - f.lsb + 1)) - 1
            for f in self.regs[reg].fields() if f.inst_name in names})

    def table_words(self, table, **fields):
        """The TBL_WDATA words of a table entry: fields named as in ita_tables, the ones split
        over two words (``*_lo``/``*_hi``) given whole under their stem."""
        words = []
        index = 0
        while "%s.W%d" % (table, index) in self.tables:
            node = self.tables["%s.W%d" % (table, index)]
            values = {}
            for field in node.fields():
                name = field.inst_name
                width = field.msb - field.lsb + 1
                stem = name[:-3] if name.endswith(("_lo", "_hi")) else None
                if name in fields:
                    values[name] = fields[name]
                elif stem in fields:
                    lo_width = self._split_width(table, stem)
                    part = fields[stem] if name.endswith("_lo") else fields[stem] >> lo_width
                    values[name] = part & ((1 << width) - 1)
            words.append(self._pack(node, values))
            index += 1
        return words

    def _split_width(self, table, stem):
        for key, node in self.tables.items():
            if key.startswith(table + ".W"):
                for field in node.fields():
                    if field.inst_name == stem + "_lo":
                        return field.msb - field.lsb + 1
        raise KeyError(stem)


def mac_int(text):
    return int(text.replace(":", ""), 16)


def payload(index, count):
    return bytes((index * 7 + pos) & 0xFF for pos in range(count))


def sized(layers, length, index):
    """layers with a Raw payload that makes the frame length bytes long."""
    head = len(bytes(layers))
    assert length >= head, (length, head)
    return layers / Raw(payload(index, length - head))


def pad(frame):
    return frame + bytes(max(0, FRAME_MIN - len(frame)))


def inject_header(bypass, dst_port=0, queue=0, src_port=0):
    """ita_inject_hdr_t of ita_pkg, byte 0 in bits 7:0: dst_port 3:0, queue_id 6:4, bypass 7,
    src_port 11:8, trace 12."""
    word = dst_port | (queue << 4) | (int(bypass) << 7) | (src_port << 8)
    return struct.pack("<Q", word)


def trap_header(src_port, reason, length):
    """ita_trap_hdr_t of ita_pkg, byte 0 in bits 7:0: src_port 3:0, trap_reason 12:8, mirror 13,
    trace 14, frame_len 26:16, the timestamp 55:32 (zero here, not compared)."""
    word = src_port | (reason << 8) | (length << 16)
    return struct.pack("<Q", word)


class Cases:
    """The command list of the bench and the counts that its frames must leave."""

    def __init__(self, regs):
        self.regs = regs
        self.np = regs.params["NUM_PORTS"]
        self.cpu = self.np
        self.qpp = regs.params["QUEUES_PER_PORT"]
        self.lines = []
        self.frames = 0
        self.expected = 0
        self.counts = {}  # counter index: value
        self.batch_frames = 0
        self.batch_expected = 0

    # ----------------------------------------------------------------------------------------
    # Register accesses
    # ----------------------------------------------------------------------------------------

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, reg, data, offset=0):
        self.lines.append("write %04x %08x" % (self.regs.addr(reg) + offset, data))

    def read(self, reg, value, mask=0xFFFFFFFF, offset=0):
        self.lines.append("read %04x %08x %08x" % (self.regs.addr(reg) + offset, value, mask))

    def poll(self, reg, value, mask):
        self.lines.append("poll %04x %08x %08x %d" % (self.regs.addr(reg), value, mask,
                                                     MAX_POLLS))

    def table(self, table, op, index, words):
        """One access as the driver's ita_tbl_access makes it; the status must be TBL_OK."""
        regs = self.regs
        self.write("TBL_INDEX", index)
        for pos, word in enumerate(words):
            self.write("TBL_WDATA[%d]" % pos, word)
        self.write("TBL_CMD", regs.value("TBL_CMD", table_id=regs.codes["ITA_TBL_" + table],
                                         op=regs.codes["ITA_OP_" + op], go=1))
        self.read("TBL_STATUS", regs.value("TBL_STATUS", busy=0, done=1,
                                           status=regs.codes["ITA_TBL_OK"]),
                  regs.mask("TBL_STATUS", "busy", "done", "status"))

    # ----------------------------------------------------------------------------------------
    # Frames and counts
    # ----------------------------------------------------------------------------------------

    def count(self, index, value):
        self.counts[index] = self.counts.get(index, 0) + value

    def frame(self, name, port, data):
        self.lines.append("frame %d %d %d %s" % (self.frames, port, len(data), name))
        self.lines.extend(ita_corpus_file.hex_lines(data))
        self.frames += 1
        self.batch_frames += 1

    def expect(self, name, port, group, data, skip_first=0, skip_count=0):
        self.lines.append("expect %d %d %d %d %d %d %s" % (self.expected, port, len(data), group,
                                                           skip_first, skip_count, name))
        self.lines.extend(ita_corpus_file.hex_lines(data))
        self.expected += 1
        self.batch_expected += 1

    def receive(self, name, port, frame, copies, drop_reason=None, header=b""):
        """An input frame on port (the CPU port with its inject header) and what leaves:
        copies of (egress port, group, frame bytes, trap reason or None). Counts the frame's
        received, transmitted and dropped frames and bytes."""
        counted_port = self.cpu if header else port
        self.frame(name, port, header + frame)
        self.count(counted_port * 8 + PORT_RX, 1)
        self.count(counted_port * 8 + PORT_RX + 1, len(frame))
        for egress, group, data, trap in copies:
            if trap is None:
                self.expect(name, egress, group, data)
            else:
                self.expect(name, egress, group, trap_header(port, trap, len(data)) + data,
                            TRAP_TS_FIRST, TRAP_TS_COUNT)
            self.count(egress * 8 + PORT_TX, 1)
            self.count(egress * 8 + PORT_TX + 1, len(data))
        if drop_reason is not None:
            self.count(counted_port * 8 + PORT_DROP, 1)
            self.count(counted_port * 8 + PORT_DROP + 1, len(frame))
            self.count(DROP_REASON_BASE + 2 * drop_reason, 1)
            self.count(DROP_REASON_BASE + 2 * drop_reason + 1, len(frame))

    def traffic(self):
        self.lines.append("traffic %d %d %d" % (self.batch_frames, self.batch_expected,
                                                TRAFFIC_TIMEOUT))
        self.batch_frames = 0
        self.batch_expected = 0

    def fast_setup(self):
        """The fast read path on the counter table, one row (both counters of an even index)
        per read of word 0, the next row after a read of word 2: the low 32 bits of the
        frame counter (word 0) and of the byte counter (word 2), every count of this test
        being below 2^32 (a gate-level read costs about 40 core cycles)."""
        regs = self.regs
        self.write("FAST_CTRL", regs.value("FAST_CTRL", table_id=regs.codes["ITA_TBL_COUNTER"],
                                           step=2, last_word=2))

    def fast_rows(self, first, rows):
        """Counter rows first, first + 2, ... through the fast read path (fast_setup), against
        the expected counts."""
        self.write("FAST_INDEX", first)
        for row in range(rows):
            for pair in range(2):
                value = self.counts.get(first + 2 * row + pair, 0)
                assert value < (1 << 32), value
                self.read("FAST_RDATA[%d]" % (2 * pair), value)


def station(port):
    return "02:00:00:00:0a:%02x" % port


def router_mac(port):
    return "02:00:00:00:f0:%02x" % port


def source(port, index):
    return "02:5e:00:00:%02x:%02x" % (port, index)


NEXTHOP_INDEX = 1
NEXTHOP_PORT = 2
NEXTHOP_DMAC = "02:00:00:00:0b:01"
ROUTE_PREFIX, ROUTE_LEN = "2001:db8:2::", 48
UNKNOWN_DMAC = "02:00:00:00:0c:99"


def setup(cases):
    regs = cases.regs
    cases.comment("Set-up: identification, stations, untagging, flooding, router MACs; "
                  "routing after the clear sweep")
    cases.read("ID", ita_reg_gen_id(regs))
    # What needs no swept table first, while the clear sweeps run.
    for port in range(cases.np + 1):
        cases.table("MAC", "INSERT", 0, regs.table_words(
            "MAC", port=port, mac=mac_int(station(port)), vid=DEFAULT_VID, is_static=1))
    cases.write("EDIT_PORT[3]", regs.value("EDIT_PORT[3]", untag_default=1))
    cases.write("FLOOD_CTRL", regs.value("FLOOD_CTRL", mode=0, bcast_flood=1))
    for port in (0, NEXTHOP_PORT):
        mac = mac_int(router_mac(port))
        cases.write("ROUTER_MAC[%d].ROUTER_MAC_LO" % port, mac & 0xFFFFFFFF)
        cases.write("ROUTER_MAC[%d].ROUTER_MAC_HI" % port, mac >> 32)
    cases.poll("L3_STATUS", regs.value("L3_STATUS", v6_ready=1, nh_ready=1),
               regs.mask("L3_STATUS", "v6_ready", "nh_ready"))
    cases.table("NEXTHOP", "WRITE", NEXTHOP_INDEX, regs.table_words(
        "NEXTHOP", action=1, port=NEXTHOP_PORT, dmac=mac_int(NEXTHOP_DMAC)))
    # The IPv6 key is the address's bits 127:64.
    prefix = int.from_bytes(socket.inet_pton(socket.AF_INET6, ROUTE_PREFIX)[:8], "big")
    cases.table("ROUTE_V6", "INSERT", 0, regs.table_words(
        "ROUTE_V6", key=prefix, len=ROUTE_LEN, nexthop=NEXTHOP_INDEX))
    cases.write("L3_CTRL", regs.value("L3_CTRL", v6_enable=1))
    # The replicator's and the ACL's tables before the first frame.
    cases.poll("MCAST_STATUS", regs.value("MCAST_STATUS", ready=1),
               regs.mask("MCAST_STATUS", "ready"))
    cases.poll("ACL_STATUS", regs.value("ACL_STATUS", ready=1, busy=0),
               regs.mask("ACL_STATUS", "ready", "busy"))


def ita_reg_gen_id(regs):
    return regs.regs["ID"].fields()[0].get_property("reset")


def udp(dst, src, length, index, ip_dst="10.1.0.1", vlan=None):
    layers = Ether(dst=dst, src=src)
    if vlan is not None:
        layers = layers / Dot1Q(prio=vlan, vlan=DEFAULT_VID)
    layers = layers / IP(src="10.0.%d.%d" % (index >> 8, index & 0xFF), dst=ip_dst)
    return bytes(sized(layers / UDP(sport=4000 + index, dport=5000), length, index))


def l2(dst, src, length, index, vlan=None):
    layers = Ether(dst=dst, src=src)
    if vlan is not None:
        layers = layers / Dot1Q(prio=vlan, vlan=DEFAULT_VID, type=ETYPE_L2)
    else:
        layers.type = ETYPE_L2
    return bytes(sized(layers, length, index))


def untagged(frame):
    """The frame without its outer VLAN tag (packet editor rule 3), padded to 60 bytes."""
    pkt = Ether(frame)
    inner = pkt[Dot1Q]
    out = Ether(dst=pkt.dst, src=pkt.src, type=inner.type) / inner.payload
    return pad(bytes(out))


def udp6(dst, src, length, index, ip_dst, hlim=64):
    layers = Ether(dst=dst, src=src) / IPv6(src="2001:db8:1::%x" % index, dst=ip_dst, hlim=hlim)
    return bytes(sized(layers / UDP(sport=4000 + index, dport=5000), length, index))


def routed(frame, egress):
    """The routed copy (packet editor rules 1 and 5): next hop's destination MAC, the egress
    port's router MAC, hop limit - 1 (IPv6 has no header checksum; the UDP checksum does not
    cover the hop limit)."""
    pkt = Ether(frame)
    pkt.dst = NEXTHOP_DMAC
    pkt.src = router_mac(egress)
    pkt[IPv6].hlim -= 1
    return pad(bytes(pkt))


def traffic(cases):
    """Every MAC port and the CPU port; groups name the frames whose order is fixed (one
    ingress port to one egress queue along one path)."""
    regs = cases.regs
    drop = {m.group(1): int(m.group(2)) for m in re.finditer(
        r"#define ITA_DROP_([A-Z_]+) (\d+)", open(os.path.join(ROOT, "sw", "ita_regs.h"),
                                                   encoding="ascii").read())}
    trap = {m.group(1): int(m.group(2)) for m in re.finditer(
        r"#define ITA_TRAP_([A-Z_]+) (\d+)", open(os.path.join(ROOT, "sw", "ita_regs.h"),
                                                   encoding="ascii").read())}
    cpu = cases.cpu
    # Lab-min: four queues per port, queue = PCP >> 1 (action resolver rule 7).
    pcp_queue = 3 - (cases.qpp.bit_length() - 1)
    cases.comment("Traffic: every MAC port and the CPU inject port")
    index = 0

    def group(ingress, egress, kind, queue=0):
        return ((ingress * 8 + egress) * 8 + queue) * 2 + kind

    def nxt():
        nonlocal index
        index += 1
        return index

    # Port 0: bridged, routed (IPv6), a route miss, hop limit 1.
    f = udp(station(1), source(0, 1), 60, nxt())
    cases.receive("p0_to_p1_60", 0, f, [(1, group(0, 1, 0), f, None)])
    f = udp6(router_mac(0), source(0, 2), 100, nxt(), "2001:db8:2::4")
    cases.receive("p0_routed_to_p2", 0, f,
                  [(NEXTHOP_PORT, group(0, NEXTHOP_PORT, 0), routed(f, NEXTHOP_PORT), None)])
    f = l2(station(3), source(0, 3), 1000, nxt())
    cases.receive("p0_to_p3_1000", 0, f, [(3, group(0, 3, 0), f, None)])
    f = udp6(router_mac(0), source(0, 4), 90, nxt(), "2001:db8:9::9")
    cases.receive("p0_no_route", 0, f, [], drop["NO_ROUTE"])
    f = udp6(router_mac(0), source(0, 5), 80, nxt(), "2001:db8:2::7", hlim=1)
    cases.receive("p0_hlim1_trap", 0, f, [(cpu, group(0, cpu, 0), f, trap["TTL_EXPIRED"])])
    # Port 1: bridged, broadcast flood, tagged frames to the untagging port and to port 0.
    f = udp(station(2), source(1, 1), 64, nxt())
    cases.receive("p1_to_p2_64", 1, f, [(2, group(1, 2, 0), f, None)])
    f = udp(BCAST, source(1, 2), 80, nxt())
    cases.receive("p1_broadcast", 1, f, [(p, group(1, p, 1), f, None)
                                         for p in range(cases.np) if p != 1])
    f = l2(station(3), source(1, 3), 68, nxt(), vlan=5)
    cases.receive("p1_tagged_to_p3_untag", 1, f,
                  [(3, group(1, 3, 0, 5 >> pcp_queue), untagged(f), None)])
    f = udp(station(0), source(1, 4), 200, nxt(), vlan=0)
    cases.receive("p1_tagged_to_p0", 1, f, [(0, group(1, 0, 0), f, None)])
    # Port 2: same-port drop, destination miss and CPU station traps, the longest frame.
    f = udp(station(2), source(2, 1), 70, nxt())
    cases.receive("p2_same_port", 2, f, [], drop["SAME_PORT"])
    f = udp(UNKNOWN_DMAC, source(2, 2), 90, nxt())
    cases.receive("p2_miss_trap", 2, f, [(cpu, group(2, cpu, 0), f, trap["DMAC_MISS"])])
    f = l2(station(0), source(2, 3), 1518, nxt())
    cases.receive("p2_to_p0_1518", 2, f, [(0, group(2, 0, 0), f, None)])
    f = udp(station(cpu), source(2, 4), 70, nxt())
    cases.receive("p2_to_cpu_station", 2, f, [(cpu, group(2, cpu, 0), f, trap["DMAC_CPU"])])
    # Port 3: bridged, odd lengths, a tagged frame kept tagged.
    f = l2(station(1), source(3, 1), 300, nxt())
    cases.receive("p3_to_p1_300", 3, f, [(1, group(3, 1, 0), f, None)])
    f = l2(station(0), source(3, 2), 61, nxt())
    cases.receive("p3_to_p0_61", 3, f, [(0, group(3, 0, 0), f, None)])
    f = udp(station(2), source(3, 3), 127, nxt(), vlan=1)
    cases.receive("p3_tagged_to_p2", 3, f, [(2, group(3, 2, 0), f, None)])
    # CPU port: bypass to port 1 queue 1, and through the pipeline as the CPU port.
    f = l2("02:00:00:00:0d:01", source(cpu, 1), 150, nxt())
    cases.receive("cpu_bypass_p1_q1", cpu, f, [(1, group(cpu, 1, 0, 1), f, None)],
                  header=inject_header(True, dst_port=1, queue=1))
    f = udp(station(2), source(cpu, 2), 66, nxt())
    cases.receive("cpu_pipeline_to_p2", cpu, f, [(2, group(cpu, 2, 0), f, None)],
                  header=inject_header(False, src_port=cpu))
    cases.traffic()
    del regs


def checks(cases):
    regs = cases.regs
    cases.comment("Counters of every port (received, transmitted, dropped) and of the drop "
                  "reasons used")
    cases.fast_setup()
    for port in range(cases.np + 1):
        cases.fast_rows(port * 8, 3)
    for index in sorted(i for i in cases.counts if i >= DROP_REASON_BASE and i % 2 == 0):
        cases.fast_rows(index, 1)
    cases.comment("Idle again: every cell free, no admission usage, no overflow or "
                  "exhaustion")
    cells = regs.params["BUFFER_BYTES"] // CELL_BYTES
    cases.read("FREE_CELLS", cells, 0x7FFF)
    cases.read("ADM_USED_CELLS", 0)
    cases.read("IRQ_RAW", 0, regs.mask("IRQ_RAW", "ingress_overflow", "buffer_exhausted",
                                       "tbl_timeout", "insert_fail"))


def generate(command):
    regs = RegMap(CONFIG)
    cases = Cases(regs)
    setup(cases)
    traffic(cases)
    checks(cases)
    head = [
        "# gate_top_lab.hex: the top-level test of the synthesized Lab-min netlist (generated,",
        "# do not edit). Generated by dv/corpus/gen_gate_cases.py (scapy builds every frame;",
        "# addresses from sw/ita_regs.rdl); command: %s" % command,
        "# Records, one a line, numbers in hex unless named decimal:",
        "#   write <addr> <data>                 AXI4-Lite write, answered OKAY",
        "#   read <addr> <value> <mask>          AXI4-Lite read, OKAY, data & mask == value",
        "#   poll <addr> <value> <mask> <reads>  read until data & mask == value (reads: decimal)",
        "#   frame <n> <port> <length> <name>    input frame n on port (decimal; port %d: the"
        % cases.cpu,
        "#                                       CPU inject port, inject header first), then",
        "#                                       its bytes",
        "#   expect <n> <port> <length> <group> <skip first> <skip count> <name>",
        "#                                       a frame that egress port must send (decimal;",
        "#                                       port %d: the CPU trap port, trap header first),"
        % cases.cpu,
        "#                                       its bytes, the skipped ones not compared;",
        "#                                       frames of one group leave in file order",
        "#   traffic <frames> <expected> <timeout>  send the frames since the last traffic",
        "#                                       record, every port at once, and wait at most",
        "#                                       timeout core cycles for the expected frames",
        "#                                       (decimal)",
        "#   end <records>",
    ]
    body = cases.lines
    records = sum(1 for line in body if not line.startswith("#") and
                  line.split(" ", 1)[0] in ("write", "read", "poll", "frame", "expect",
                                            "traffic"))
    return "\n".join(head + body + ["end %d" % records]) + "\n"


if __name__ == "__main__":
    sys.exit(ita_corpus_file.main(__doc__, "dv/corpus/gen_gate_cases.py", DEFAULT_OUT, generate,
                                  "gate_corpus_check", "frame", "frames"))
