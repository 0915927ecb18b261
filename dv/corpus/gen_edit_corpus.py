#!/usr/bin/env python3
"""Directed packet-editor corpus of Itasca-ESW: input frames, edit settings and the edited
frames, built with scapy.

Writes dv/tests/cases/edit_corpus.hex. Every case is an input frame, the settings of the
copy's edit (edit index, the 128-bit next-hop entry in the table-access layout, the egress
port's router MAC, EDIT_PORT untag_default and PORT_VLAN default VID), the header summary
(VLAN tags, MPLS labels, L3 kind) and the expected output frame. The expected frame is built
by scapy from the edited header list (packet editor chapter, "Edit semantics", rules 1 to 7):
MACs, tags and labels are scapy layers, the IPv4 header checksum is recomputed by scapy over
the whole header (never updated incrementally), and a frame shorter than 60 bytes is padded
with zero bytes. The editor's own incremental update must give the same checksum.

Stacks: the reference parser design's full, IPv4-only and simple-L2 stacks ("Design
Methodology of Configurable High Performance Packet Parser for FPGA", section V) and every
VLAN (0 to 2 tags, TPID 0x8100 or 0x88A8) and MPLS (0 to 2 labels) depth over IPv4 (with and
without options), IPv6 (with and without extension headers) and a non-IP payload.

802.1Q bridging by the VLAN table (rule 2b): bridged copies of a VLAN leaving a port that is
an untagged member (the outer tag removed: one tag, two tags, the 0x88A8 TPID) or a tagged
member (an untagged frame gets {0x8100, PCP 0, DEI 0, VID}; a tagged one is kept), with and
without a DSCP rewrite, at 60 bytes (a pop pads to 60) and longer. Model only (top = 0), as
the DSCP cases; vlan_bridging checks the switch against that model. A set of replay cases
(names rp_*, top = 1) with VIDs 2 to 15 runs through the switch in the edit test.

MPLS TTL models of a pop (rule 4, EDIT_CTRL.mpls_ttl_uniform; RFC 3443, "Time To Live (TTL)
Processing in Multi-Protocol Label Switching (MPLS) Networks", sections 3.1 and 3.2): the pop
of one of two labels and of the last label over IPv4 (with and without options) and IPv6, 0 to 2
tags, under the pipe model (the IP TTL decremented) and the uniform model (the popped label's
TTL, decremented, copied into the next label or into the IP TTL or hop limit; the IPv4
checksum recomputed by scapy), with label TTLs 0, 1 and 2, above and below the IP TTL, and with
a DSCP rewrite (model only).

DSCP rewrite (rule 7, the ternary ACL's profile action): cases with a DSCP set it in the IPv4
TOS or the IPv6 traffic class (ECN kept), the IPv4 checksum recomputed by scapy; they are
checked against the reference model only (top = 0), and the ACL test checks the switch's
edited frames against that model; the replay cases (rp_*, top = 1) have the edit test program
an ACL rule with the DSCP-rewrite profile and run them through the switch.

Top-level replay: a case with top = 1 is one the switch can produce from its input frame by
routing or bridging (IP with TTL 2 or more for a routed copy). Its slot s (0 to 3) names the
egress port s and the ingress port (s + 1) mod 4; the router MAC of port p is
02:52:00:00:00:1p (ROUTER_MAC_BASE + p), so a routed input frame carries the ingress port's
router MAC, and its destination lies in 10.0.s.0/24 or 2001:db8:0:s::/64, whose route gives
next hop s + 1 (the case's edit index). A bridged case (edit index 0) carries the station MAC
02:00:00:00:0e:0s, which the testbench installs on port s. Cases with top = 0 (TTL 0 or 1 on
an edited copy, an edited copy without IP, as a multicast copy may be) are checked against
the reference model only. The output is deterministic (fixed seed).

Usage: gen_edit_corpus.py [--out FILE]   write the corpus
       gen_edit_corpus.py --check [FILE]  regenerate and fail (exit 1) if FILE differs
"""

import os
import random
import sys

from scapy.all import (  # pylint: disable=no-name-in-module
    IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption_NOP, IPv6, IPv6ExtHdrDestOpt,
    IPv6ExtHdrHopByHop, PadN, Raw, conf, load_contrib)

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ita_corpus_file  # noqa: E402  pylint: disable=wrong-import-position

load_contrib("mpls")
from scapy.contrib.mpls import MPLS  # noqa: E402  pylint: disable=wrong-import-position

conf.verb = 0

DEFAULT_OUT = "dv/tests/cases/edit_corpus.hex"
SEED = 20261219
FRAME_MIN = 60
FRAME_MAX = 1522
SLOTS = 4
ROUTER_MAC_BASE = 0x025200000010
STATION_MAC_BASE = 0x020000000E00

VLAN_NONE, VLAN_PUSH, VLAN_POP, VLAN_REWRITE = range(4)
MPLS_NONE, MPLS_PUSH, MPLS_POP, MPLS_SWAP = range(4)
L3_NONE, L3_IPV4, L3_IPV6 = range(3)
ETYPE = {L3_IPV4: 0x0800, L3_IPV6: 0x86DD, L3_NONE: 0x88B5}


def mac_str(value):
    return ":".join("%02x" % ((value >> (8 * i)) & 0xFF) for i in range(5, -1, -1))


class Frame:
    """A frame as a header list: MACs, tags (tpid, pcp, dei, vid), the ethertype after the
    tags, labels (label, tc, s, ttl), the L3 part as scapy dissected it (or raw bytes) and the
    L3 kind."""

    def __init__(self, dst, src, tags, etype, labels, l3, l3_kind):
        self.dst, self.src = dst, src
        self.tags, self.etype, self.labels = list(tags), etype, list(labels)
        self.l3, self.l3_kind = l3, l3_kind

    def copy(self):
        return Frame(self.dst, self.src, self.tags, self.etype, self.labels,
                     self.l3.copy(), self.l3_kind)

    def to_bytes(self):
        types = [t[0] for t in self.tags] + [self.etype]
        out = bytes(Ether(dst=mac_str(self.dst), src=mac_str(self.src), type=types[0]))
        for i, (tpid, pcp, dei, vid) in enumerate(self.tags):
            cls = Dot1AD if tpid == 0x88A8 else Dot1Q
            out += bytes(cls(prio=pcp, dei=dei, vlan=vid, type=types[i + 1]))
        for label, tc, s, ttl in self.labels:
            out += bytes(MPLS(label=label, cos=tc, s=s, ttl=ttl))
        return out + bytes(self.l3)


def dissect_l3(data, kind):
    if kind == L3_IPV4:
        return IP(data)
    if kind == L3_IPV6:
        return IPv6(data)
    return Raw(data)


class Settings:
    """Edit settings of one copy: the next-hop entry fields and the egress port's registers."""

    def __init__(self, **kw):
        self.edit_idx = 0
        self.vlan_op = VLAN_NONE
        self.vlan_vid = self.vlan_pcp = self.vlan_dei = self.vlan_tpid = 0
        self.mpls_op = MPLS_NONE
        self.mpls_two = 0
        self.label0 = self.label1 = 0
        self.mpls_tc = self.mpls_ttl_set = self.mpls_ttl = 0
        self.dmac = 0
        self.rmac = 0
        self.untag = 0
        self.default_vid = 1
        self.port = 0
        self.dscp = None  # the ACL's DSCP rewrite (rule 7), None: none
        self.vlan_table = None  # rule 2b: (VID, untagged member), None: not VLAN-tagged
        self.uniform = 0  # EDIT_CTRL.mpls_ttl_uniform: the MPLS TTL model of a pop
        for key, value in kw.items():
            assert hasattr(self, key), key
            setattr(self, key, value)

    def entry(self):
        """The next-hop entry (TBL_NEXTHOP layout of the action resolver chapter), action
        NH_FORWARD to the slot's port."""
        fields = ((1, 0, 2), (self.vlan_op, 2, 2), (self.port, 4, 4), (self.vlan_vid, 8, 12),
                  (self.mpls_op, 20, 2), (self.mpls_two, 22, 1), (self.vlan_tpid, 23, 1),
                  (self.label0, 24, 20), (self.label1, 44, 20), (self.dmac, 64, 48),
                  (self.vlan_pcp, 112, 3), (self.vlan_dei, 115, 1), (self.mpls_tc, 116, 3),
                  (self.mpls_ttl_set, 119, 1), (self.mpls_ttl, 120, 8))
        value = 0
        for field, pos, width in fields:
            assert 0 <= field < (1 << width), (field, pos)
            value |= field << pos
        return value


def edit(frame, cfg):
    """The output frame of the packet editor chapter's rules 1 to 7, as scapy builds it."""
    out = frame.copy()
    routed = cfg.edit_idx > 0
    if cfg.vlan_table is not None:
        # Rule 2b: a bridged copy tagged by the VLAN table, no other edit but rule 7.
        assert not routed
        vid, untagged = cfg.vlan_table
        if out.tags and untagged:
            out.tags.pop(0)
        elif not out.tags and not untagged:
            out.tags.insert(0, (0x8100, 0, 0, vid))
        return finish(frame, out, cfg)
    n_recv_tags = len(frame.tags)
    pushed = popped = False
    if routed:
        # Rule 1: MAC rewrite.
        out.dst, out.src = cfg.dmac, cfg.rmac
        # Rule 2: VLAN operation.
        if cfg.vlan_op == VLAN_PUSH:
            out.tags.insert(0, (0x88A8 if cfg.vlan_tpid else 0x8100, cfg.vlan_pcp,
                                cfg.vlan_dei, cfg.vlan_vid))
            pushed = True
        elif cfg.vlan_op == VLAN_POP and out.tags:
            out.tags.pop(0)
            popped = True
        elif cfg.vlan_op == VLAN_REWRITE and out.tags:
            tpid, _, dei, _ = out.tags[0]
            out.tags[0] = (tpid, cfg.vlan_pcp, dei, cfg.vlan_vid)
    # Rule 3: egress untagging (never after a pop, at most one tag removed).
    if cfg.untag and out.tags and not (routed and cfg.vlan_op == VLAN_POP) and not popped:
        if out.tags[0][3] == cfg.default_vid:
            out.tags.pop(0)
    assert len(out.tags) >= n_recv_tags - 1 and len(out.tags) <= n_recv_tags + 1
    del pushed
    if routed:
        # Rule 5 first (rule 4's TTL copy takes the TTL as sent); a swap that takes place is a
        # label switch and leaves the IP header alone.
        ip_ttl = None
        m = len(frame.labels)
        swap = cfg.mpls_op == MPLS_SWAP and m > 0
        pop = cfg.mpls_op == MPLS_POP and (m == 2 or (m == 1 and frame.l3_kind != L3_NONE))
        # Rule 4's uniform model: the popped label's TTL, decremented, goes below it.
        pop_ttl = max(frame.labels[0][3] - 1, 0) if m else 0
        if swap or (pop and cfg.uniform and m == 2):
            pass
        elif pop and cfg.uniform and frame.l3_kind == L3_IPV4:
            out.l3.ttl = pop_ttl
            del out.l3.chksum  # scapy recomputes it over the whole header
        elif pop and cfg.uniform and frame.l3_kind == L3_IPV6:
            out.l3.hlim = pop_ttl
        elif frame.l3_kind == L3_IPV4:
            if out.l3.ttl > 0:
                out.l3.ttl -= 1
                del out.l3.chksum  # scapy recomputes it over the whole header
            ip_ttl = out.l3.ttl
        elif frame.l3_kind == L3_IPV6:
            if out.l3.hlim > 0:
                out.l3.hlim -= 1
            ip_ttl = out.l3.hlim
        # Rule 4: MPLS operation.
        if cfg.mpls_op == MPLS_PUSH:
            assert cfg.mpls_ttl_set or ip_ttl is not None, "TTL copy without an IP header"
            ttl = cfg.mpls_ttl if cfg.mpls_ttl_set else ip_ttl
            new = [cfg.label0] + ([cfg.label1] if cfg.mpls_two else [])
            labels = [(lbl, cfg.mpls_tc, 0, ttl) for lbl in new]
            if m == 0:
                labels[-1] = labels[-1][:2] + (1, ttl)
                out.etype = 0x8847
            out.labels = labels + out.labels
        elif cfg.mpls_op == MPLS_SWAP and m > 0:
            _, tc, s, ttl = out.labels[0]
            out.labels[0] = (cfg.label0, tc, s, max(ttl - 1, 0))
        elif cfg.mpls_op == MPLS_POP and m > 0:
            if m == 2:
                if cfg.uniform:
                    label, tc, s_bit, _ = out.labels[1]
                    out.labels[1] = (label, tc, s_bit, pop_ttl)
                out.labels.pop(0)
            elif frame.l3_kind != L3_NONE:
                out.labels.pop(0)
                out.etype = ETYPE[frame.l3_kind]
    return finish(frame, out, cfg)


def finish(frame, out, cfg):
    """Rule 7 and rule 6 on the edited header list."""
    # Rule 7: the DSCP rewrite, on every copy with an IP header; ECN kept.
    if cfg.dscp is not None and frame.l3_kind == L3_IPV4:
        out.l3.tos = (cfg.dscp << 2) | (out.l3.tos & 3)
        del out.l3.chksum  # scapy recomputes it over the whole header
    elif cfg.dscp is not None and frame.l3_kind == L3_IPV6:
        out.l3.tc = (cfg.dscp << 2) | (out.l3.tc & 3)
    data = out.to_bytes()
    if len(data) < FRAME_MIN:
        data += bytes(FRAME_MIN - len(data))
    return data


class Corpus:
    """Deterministic case builder on one random generator."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.cases = []

    def rand_bytes(self, n):
        return bytes(self.rng.getrandbits(8) for _ in range(n))

    def ucast(self):
        return self.rng.getrandbits(48) & ~(1 << 40)

    def l3_bytes(self, kind, slot, l4, ihl=5, exts=0, ttl=None, ident=None):
        """The L3 header and an L4 header, as scapy builds them; the destination in the
        slot's route."""
        if ttl is None:
            ttl = self.rng.randrange(2, 256)
        if kind == L3_IPV4:
            kw = dict(src="192.0.2.%d" % self.rng.randrange(1, 255),
                      dst="10.0.%d.%d" % (slot, self.rng.randrange(1, 255)), ttl=ttl,
                      tos=self.rng.getrandbits(8),
                      id=self.rng.getrandbits(16) if ident is None else ident,
                      proto=6 if l4 == "TCP" else 17)
            if ihl > 5:
                kw["options"] = [IPOption_NOP()] * ((ihl - 5) * 4)
            pkt = IP(**kw)
        elif kind == L3_IPV6:
            nh = 6 if l4 == "TCP" else 17
            pkt = IPv6(src="2001:db8:ffff::%x" % self.rng.getrandbits(16),
                       dst="2001:db8:0:%x::%x:%x" % (slot, self.rng.getrandbits(16),
                                                         self.rng.getrandbits(16)), hlim=ttl,
                       tc=self.rng.getrandbits(8), fl=self.rng.getrandbits(20),
                       nh=0 if exts else nh)
            if exts:
                pkt = pkt / IPv6ExtHdrHopByHop(nh=60, len=0, options=[PadN(optlen=4,
                                                                          optdata=bytes(4))])
                pkt = pkt / IPv6ExtHdrDestOpt(nh=nh, len=0, options=[PadN(optlen=4,
                                                                         optdata=bytes(4))])
        else:
            # Neither IPv4 nor IPv6 by its first nibble (the parser's choice after a label).
            return bytes([0x12]) + self.rand_bytes(27)
        if l4 == "TCP":
            pkt = pkt / TCP(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536),
                            seq=self.rng.getrandbits(32), flags="PA")
        else:
            pkt = pkt / UDP(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536))
        return pkt

    def frame(self, tags, n_labels, kind, slot, size, routed, l4="UDP", **l3kw):
        """An input frame of size bytes: the header stack, a payload the IP lengths cover,
        then padding to size when the headers are longer than the length asked."""
        ingress = (slot + 1) % SLOTS
        dst = ROUTER_MAC_BASE + ingress if routed else STATION_MAC_BASE + slot
        vlan = [(tpid, self.rng.randrange(8), self.rng.randrange(2), vid)
                for tpid, vid in tags]
        labels = [(self.rng.randrange(16, 1 << 20), self.rng.randrange(8),
                   int(i == n_labels - 1), self.rng.randrange(2, 256))
                  for i in range(n_labels)]
        etype = self.rng.choice((0x8847, 0x8848)) if n_labels else ETYPE[kind]
        l3 = self.l3_bytes(kind, slot, l4, **l3kw)
        hdr = 14 + 4 * (len(tags) + n_labels)
        room = size - hdr - len(bytes(l3))
        if kind != L3_NONE and room > 0:
            l3 = l3 / Raw(self.rand_bytes(room))
        data = Frame(dst, 0x02AA00000000 | self.rng.getrandbits(24), vlan, etype, labels, l3,
                     kind).to_bytes()
        if len(data) < size:
            data += self.rand_bytes(size - len(data))
        return data

    def add(self, name, data, tags, n_labels, kind, cfg, top=1, replay=False):
        """Appends one case: the input dissected into a header list, the expected output.
        A DSCP or VLAN-table case is replayed at the top level only when asked (replay)."""
        assert FRAME_MIN <= len(data) <= FRAME_MAX, (name, len(data))
        hdr = 14 + 4 * (len(tags) + n_labels)
        pos = 12
        vlan = []
        for _ in tags:
            tag = Dot1Q(data[pos + 2:pos + 4] + b"\x00\x00")
            vlan.append((int.from_bytes(data[pos:pos + 2], "big"), tag.prio, tag.dei, tag.vlan))
            pos += 4
        etype = int.from_bytes(data[pos:pos + 2], "big")
        labels = []
        for i in range(n_labels):
            lbl = MPLS(data[hdr - 4 * (n_labels - i):hdr - 4 * (n_labels - i) + 4])
            labels.append((lbl.label, lbl.cos, lbl.s, lbl.ttl))
        frame = Frame(int.from_bytes(data[0:6], "big"), int.from_bytes(data[6:12], "big"), vlan,
                      etype, labels, dissect_l3(data[hdr:], kind), kind)
        assert frame.to_bytes() == data, name  # the header list rebuilds the input exactly
        ttl = None
        if kind == L3_IPV4:
            ttl = frame.l3.ttl
        elif kind == L3_IPV6:
            ttl = frame.l3.hlim
        if cfg.edit_idx and (ttl is None or ttl < 2):
            top = 0
        if (cfg.dscp is not None or cfg.vlan_table is not None) and not replay:
            top = 0
        self.cases.append((name, top, cfg, (len(tags), n_labels, kind), data, edit(frame, cfg)))


def routed_cfg(c, slot, **kw):
    cfg = Settings(edit_idx=slot + 1, port=slot, dmac=c.ucast(), rmac=ROUTER_MAC_BASE + slot,
                   **kw)
    return cfg


STACKS = (
    # name, tags (tpid, vid), labels, L3 kind, extra L3 arguments
    ("full_ipv6", ((0x8100, 10), (0x8100, 20)), 2, L3_IPV6, dict(exts=1, l4="TCP")),
    ("full_ipv4", ((0x88A8, 10), (0x8100, 20)), 2, L3_IPV4, dict(l4="TCP")),
    ("ipv4only", ((0x8100, 30), (0x88A8, 40)), 2, L3_IPV4, dict(l4="UDP")),
    ("simple_l2_ipv4", (), 0, L3_IPV4, dict(l4="UDP")),
    ("simple_l2_ipv6", (), 0, L3_IPV6, dict(l4="UDP")),
    ("v1_ipv4_opt", ((0x8100, 100),), 0, L3_IPV4, dict(ihl=8, l4="TCP")),
    ("v1_m1_ipv6", ((0x88A8, 4094),), 1, L3_IPV6, dict(l4="UDP")),
    ("m1_ipv4", (), 1, L3_IPV4, dict(l4="TCP")),
    ("v2_m1_ipv6x", ((0x8100, 1), (0x8100, 5)), 1, L3_IPV6, dict(exts=1, l4="UDP")),
    ("m2_ipv4_opt", (), 2, L3_IPV4, dict(ihl=15, l4="UDP")),
)

EDITS = (
    # name, settings
    ("mac", {}),
    ("vpush8100", dict(vlan_op=VLAN_PUSH, vlan_tpid=0)),
    ("vpush88a8", dict(vlan_op=VLAN_PUSH, vlan_tpid=1)),
    ("vpop", dict(vlan_op=VLAN_POP)),
    ("vrewrite", dict(vlan_op=VLAN_REWRITE)),
    ("mpush1_copy", dict(mpls_op=MPLS_PUSH)),
    ("mpush1_set", dict(mpls_op=MPLS_PUSH, mpls_ttl_set=1)),
    ("mpush2_copy", dict(mpls_op=MPLS_PUSH, mpls_two=1)),
    ("mpush2_set", dict(mpls_op=MPLS_PUSH, mpls_two=1, mpls_ttl_set=1)),
    ("mswap", dict(mpls_op=MPLS_SWAP)),
    ("mpop", dict(mpls_op=MPLS_POP)),
    ("vpush_mpush2", dict(vlan_op=VLAN_PUSH, mpls_op=MPLS_PUSH, mpls_two=1)),
    ("vpop_mpop", dict(vlan_op=VLAN_POP, mpls_op=MPLS_POP)),
    ("vrewrite_mswap", dict(vlan_op=VLAN_REWRITE, mpls_op=MPLS_SWAP)),
    ("vpush_mpop", dict(vlan_op=VLAN_PUSH, mpls_op=MPLS_POP, vlan_tpid=1)),
    ("vpop_mpush1", dict(vlan_op=VLAN_POP, mpls_op=MPLS_PUSH, mpls_ttl_set=1)),
)


def randomize(c, cfg):
    """Random field values of the next-hop entry (those of the operation and the others)."""
    cfg.vlan_vid = c.rng.randrange(4096)
    cfg.vlan_pcp = c.rng.randrange(8)
    cfg.vlan_dei = c.rng.randrange(2)
    cfg.label0 = c.rng.randrange(1 << 20)
    cfg.label1 = c.rng.randrange(1 << 20)
    cfg.mpls_tc = c.rng.randrange(8)
    cfg.mpls_ttl = c.rng.randrange(256)


def sizes(c, long_frame):
    """60 bytes, a short length, and a longer one (up to 1518 bytes for some edits)."""
    return (FRAME_MIN, c.rng.randrange(61, 200),
            c.rng.randrange(400, 1519) if long_frame else c.rng.randrange(200, 400))


def checksum_frame(c, slot, routed, target):
    """A 64-byte untagged IPv4 frame with TTL 33 whose header checksum is target."""
    state = c.rng.getstate()
    base = c.frame((), 0, L3_IPV4, slot, 64, routed, ttl=33, ident=0)
    # The checksum is ~(S +' id) for the sum S of the other words: solve for id.
    total = ~int.from_bytes(base[24:26], "big") & 0xFFFF
    want = ~target & 0xFFFF
    ident = (want - total) % 0xFFFF
    for guess in (ident, ident + 0xFFFF):
        c.rng.setstate(state)
        data = c.frame((), 0, L3_IPV4, slot, 64, routed, ttl=33, ident=guess & 0xFFFF)
        if int.from_bytes(data[24:26], "big") == target:
            return data
    raise SystemExit("no identification gives checksum %04x" % target)


def build_corpus():
    c = Corpus(SEED)
    n = 0
    # Every edit over every stack, at three lengths from 60 bytes up.
    for sname, tags, n_labels, kind, l3kw in STACKS:
        for e, (ename, kw) in enumerate(EDITS):
            for size in sizes(c, e % 4 == 0):
                slot = n % SLOTS
                n += 1
                cfg = routed_cfg(c, slot)
                randomize(c, cfg)
                for key, value in kw.items():
                    setattr(cfg, key, value)
                data = c.frame(tags, n_labels, kind, slot, size, True, **l3kw)
                c.add("%s_%s_%d" % (sname, ename, size), data, tags, n_labels, kind, cfg)
    # Every frame length from 60 to 200 bytes and a spread to 1522 with a push and a pop
    # (frames that grow and shrink across word boundaries).
    for size in list(range(FRAME_MIN, 201)) + [255, 256, 257, 511, 512, 513, 1000, 1514,
                                                1518, 1522]:
        for ename, tags, n_labels, kw in (
                ("grow", ((0x8100, 7),), 0, dict(vlan_op=VLAN_PUSH, mpls_op=MPLS_PUSH,
                                                 mpls_two=1)),
                ("shrink", ((0x8100, 7),), 1, dict(vlan_op=VLAN_POP, mpls_op=MPLS_POP))):
            slot = n % SLOTS
            n += 1
            cfg = routed_cfg(c, slot, **kw)
            randomize(c, cfg)
            for key, value in kw.items():
                setattr(cfg, key, value)
            data = c.frame(tags, n_labels, L3_IPV4, slot, size, True)
            c.add("len_%s_%d" % (ename, size), data, tags, n_labels, L3_IPV4, cfg)
    # Pop to a short frame: padding to 60 (one tag, one label, both).
    for name, tags, n_labels, kw in (
            ("pad_vpop", ((0x8100, 9),), 0, dict(vlan_op=VLAN_POP)),
            ("pad_mpop", (), 1, dict(mpls_op=MPLS_POP)),
            ("pad_vpop_mpop", ((0x88A8, 9),), 1, dict(vlan_op=VLAN_POP, mpls_op=MPLS_POP)),
            ("pad_vpop_mpop_v2m2", ((0x88A8, 9), (0x8100, 3)), 2,
             dict(vlan_op=VLAN_POP, mpls_op=MPLS_POP))):
        for size in (60, 61, 63, 64, 67, 68, 69):
            slot = n % SLOTS
            n += 1
            cfg = routed_cfg(c, slot, **kw)
            data = c.frame(tags, n_labels, L3_IPV4, slot, size, True)
            c.add("%s_%d" % (name, size), data, tags, n_labels, L3_IPV4, cfg)
    # Swapped-label TTL: 2, 1 and 0 (the IP TTL stays above 1).
    for ttl in (2, 1, 0, 255):
        for n_labels in (1, 2):
            slot = n % SLOTS
            n += 1
            cfg = routed_cfg(c, slot, mpls_op=MPLS_SWAP, label0=c.rng.randrange(1 << 20))
            data = bytearray(c.frame((), n_labels, L3_IPV6, slot, 80, True))
            data[14 + 3] = ttl  # the top label's TTL
            c.add("swap_ttl%d_m%d" % (ttl, n_labels), bytes(data), (), n_labels, L3_IPV6, cfg)
    # IPv4 TTL and checksum: TTL 2 and 255, and identifications that place the checksum at
    # the end-around carry of the update (the header checksum near 0x0000 and 0xFFFF).
    for ttl in (2, 3, 64, 255):
        slot = n % SLOTS
        n += 1
        cfg = routed_cfg(c, slot)
        data = c.frame((), 0, L3_IPV4, slot, 60, True, ttl=ttl)
        c.add("ipv4_ttl%d" % ttl, data, (), 0, L3_IPV4, cfg)
    for target in (0x0000, 0x0001, 0x00FF, 0x0100, 0xFEFE, 0xFEFF, 0xFF00, 0xFFFE):
        slot = n % SLOTS
        n += 1
        cfg = routed_cfg(c, slot)
        data = checksum_frame(c, slot, True, target)
        c.add("ipv4_csum%04x" % target, data, (), 0, L3_IPV4, cfg)
    for ttl in (2, 255):
        slot = n % SLOTS
        n += 1
        cfg = routed_cfg(c, slot)
        data = c.frame(((0x8100, 3),), 0, L3_IPV6, slot, 90, True, ttl=ttl)
        c.add("ipv6_hlim%d" % ttl, data, ((0x8100, 3),), 0, L3_IPV6, cfg)
    # Egress untagging: bridged copies (only rule 3) and routed copies after each VLAN
    # operation, the outer VID equal to the default VID or not.
    for vid_default in (1, 100, 4094):
        for name, tags, routed, kw in (
                ("br_untag_v1", ((0x8100, vid_default),), False, {}),
                ("br_keep_v1", ((0x8100, (vid_default + 1) % 4096),), False, {}),
                ("br_untag_v2", ((0x88A8, vid_default), (0x8100, vid_default)), False, {}),
                ("br_untag_v0", (), False, {}),
                ("rt_push_cancel", ((0x8100, 5),), True,
                 dict(vlan_op=VLAN_PUSH, vlan_vid=vid_default)),
                ("rt_push_keep", ((0x8100, vid_default),), True,
                 dict(vlan_op=VLAN_PUSH, vlan_vid=(vid_default + 2) % 4096)),
                ("rt_rewrite_untag", ((0x88A8, 5), (0x8100, 6)), True,
                 dict(vlan_op=VLAN_REWRITE, vlan_vid=vid_default)),
                ("rt_pop_no_second", ((0x8100, 5), (0x8100, vid_default)), True,
                 dict(vlan_op=VLAN_POP)),
                ("rt_none_untag", ((0x8100, vid_default),), True, {}),
                ("rt_untag_mpush", ((0x8100, vid_default),), True,
                 dict(mpls_op=MPLS_PUSH, mpls_two=1))):
            for size in (60, c.rng.randrange(61, 300)):
                slot = n % SLOTS
                n += 1
                if routed:
                    cfg = routed_cfg(c, slot, untag=1, default_vid=vid_default, **kw)
                    randomize(c, cfg)
                    for key, value in kw.items():
                        setattr(cfg, key, value)
                else:
                    cfg = Settings(untag=1, default_vid=vid_default, port=slot)
                kind = c.rng.choice((L3_IPV4, L3_IPV6))
                data = c.frame(tags, 0, kind, slot, size, routed)
                c.add("%s_vid%d_%d" % (name, vid_default, size), data, tags, 0, kind, cfg)
    # untag_default clear: a bridged copy whose VID is the default leaves tagged.
    slot = n % SLOTS
    n += 1
    data = c.frame(((0x8100, 1),), 0, L3_IPV4, slot, 70, False)
    c.add("br_untag_off", data, ((0x8100, 1),), 0, L3_IPV4, Settings(default_vid=1, port=slot))
    # Model only: IP TTL 1 and 0 on an edited copy (1 becomes 0, 0 stays 0 with the checksum
    # unchanged), and edited copies without an IP header (MPLS pop after a non-IP label).
    for ttl in (1, 0):
        for kind in (L3_IPV4, L3_IPV6):
            slot = n % SLOTS
            n += 1
            cfg = routed_cfg(c, slot, mpls_op=MPLS_PUSH)
            data = c.frame((), 0, kind, slot, 60, True, ttl=ttl)
            c.add("ip_ttl%d_%d" % (ttl, kind), data, (), 0, kind, cfg)
    for n_labels in (1, 2):
        slot = n % SLOTS
        n += 1
        cfg = routed_cfg(c, slot, mpls_op=MPLS_POP)
        data = c.frame(((0x8100, 8),), n_labels, L3_NONE, slot, 64, True)
        c.add("nonip_mpop_m%d" % n_labels, data, ((0x8100, 8),), n_labels, L3_NONE, cfg)
    n = dscp_cases(c, n)
    n = vlan_table_cases(c, n)
    n = replay_cases(c, n)
    mpls_ttl_cases(c, n)
    return c.cases


# Received taggings of the VLAN-table cases: name, tags (TPID, VID; the outer VID is the case's
# VLAN), MPLS labels, L3 kind.
VLAN_TAGGINGS = (
    ("v0_ipv4", (), 0, L3_IPV4), ("v0_ipv6", (), 0, L3_IPV6),
    ("v1_ipv4", ((0x8100, 0),), 0, L3_IPV4), ("v1_ad_ipv6", ((0x88A8, 0),), 0, L3_IPV6),
    ("v2_ipv4", ((0x8100, 0), (0x8100, 77)), 0, L3_IPV4),
    ("v1_m1_ipv4", ((0x8100, 0),), 1, L3_IPV4), ("v0_nonip", (), 1, L3_NONE))


def mpls_ttl_cases(c, n):
    """Rule 4's MPLS TTL models of a pop: pipe and uniform, one and two labels, label TTLs at
    the edges and above and below the IP TTL. The label TTL is written into the frame after
    it is built (the labels carry no checksum)."""
    for sname, tags, n_labels, kind, l3kw in (
            ("m1_ipv4", (), 1, L3_IPV4, dict(l4="UDP")),
            ("v1_m1_ipv4", ((0x8100, 11),), 1, L3_IPV4, dict(l4="TCP")),
            ("v2_m1_ipv4", ((0x88A8, 12), (0x8100, 13)), 1, L3_IPV4, dict(l4="UDP")),
            ("m1_ipv4_opt", (), 1, L3_IPV4, dict(ihl=6, l4="UDP")),
            ("m1_ipv6", (), 1, L3_IPV6, dict(l4="UDP")),
            ("v1_m1_ipv6", ((0x8100, 14),), 1, L3_IPV6, dict(l4="TCP")),
            ("v2_m1_ipv6x", ((0x8100, 15), (0x8100, 16)), 1, L3_IPV6, dict(exts=1, l4="UDP")),
            ("m2_ipv4", (), 2, L3_IPV4, dict(l4="UDP")),
            ("v1_m2_ipv6", ((0x8100, 17),), 2, L3_IPV6, dict(l4="UDP")),
            ("v2_m2_ipv4", ((0x8100, 18), (0x88A8, 19)), 2, L3_IPV4, dict(l4="TCP"))):
        for lname, label_ttl, ip_ttl in (("l0", 0, 64), ("l1", 1, 64), ("l2", 2, 64),
                                         ("above", 200, 17), ("below", 9, 250),
                                         ("equal", 65, 64)):
            for uniform in (0, 1):
                slot = n % SLOTS
                n += 1
                cfg = routed_cfg(c, slot, mpls_op=MPLS_POP, uniform=uniform)
                randomize(c, cfg)
                cfg.mpls_op = MPLS_POP
                data = bytearray(c.frame(tags, n_labels, kind, slot, c.rng.choice((60, 64, 100)),
                                         True, ttl=ip_ttl, **l3kw))
                data[14 + 4 * len(tags) + 3] = label_ttl
                c.add("mttl_%s_%s_%s" % ("uniform" if uniform else "pipe", sname, lname),
                      bytes(data), tags, n_labels, kind, cfg)
    # With a DSCP rewrite (both checksum terms; model only) and with a VLAN push and pop.
    for sname, tags, n_labels, kind, kw in (
            ("dscp_m1_ipv4", (), 1, L3_IPV4, dict(dscp=1)),
            ("dscp_v1_m1_ipv4", ((0x8100, 20),), 1, L3_IPV4, dict(dscp=46)),
            ("dscp_m1_ipv6", (), 1, L3_IPV6, dict(dscp=10)),
            ("vpush_m1_ipv4", (), 1, L3_IPV4, dict(vlan_op=VLAN_PUSH)),
            ("vpop_v1_m1_ipv4", ((0x8100, 21),), 1, L3_IPV4, dict(vlan_op=VLAN_POP)),
            ("vpop_v1_m2_ipv6", ((0x8100, 22),), 2, L3_IPV6, dict(vlan_op=VLAN_POP))):
        for uniform in (0, 1):
            slot = n % SLOTS
            n += 1
            cfg = routed_cfg(c, slot, uniform=uniform)
            randomize(c, cfg)
            cfg.mpls_op = MPLS_POP
            for key, value in kw.items():
                setattr(cfg, key, value)
            data = bytearray(c.frame(tags, n_labels, kind, slot, 80, True, ttl=100))
            data[14 + 4 * len(tags) + 3] = c.rng.randrange(2, 256)
            c.add("mttl_%s_%s" % ("uniform" if uniform else "pipe", sname), bytes(data), tags,
                  n_labels, kind, cfg)
    return n


def vlan_table_cases(c, n):
    """Rule 2b: every received tagging against an untagged and a tagged member port."""
    for name, tags, n_labels, kind in VLAN_TAGGINGS:
        for untagged in (1, 0):
            for dscp in (None, c.rng.randrange(64)):
                for size in (FRAME_MIN, c.rng.randrange(61, 300)):
                    slot = n % SLOTS
                    n += 1
                    vid = c.rng.randrange(1, 4095)
                    # The outer tag carries the frame's VLAN.
                    vtags = tuple((tpid, vid if i == 0 else v) for i, (tpid, v) in enumerate(tags))
                    data = c.frame(vtags, n_labels, kind, slot, size, False)
                    cfg = Settings(port=slot, dscp=dscp, vlan_table=(vid, untagged))
                    c.add("vt_%s_%s%s_%d" % (name, "untagged" if untagged else "tagged",
                                             "_dscp" if dscp is not None else "", size),
                          data, vtags, n_labels, kind, cfg)
    return n


def replay_cases(c, n):
    """Top-level replays of rule 2b and rule 7 (top = 1): the VLAN-table cases with VIDs 2 to
    15 (within Lab-min's 16-entry table), every received tagging against an untagged and a
    tagged member, half of them with a DSCP rewrite; DSCP rewrites of bridged and routed
    copies (with a push, a pop and a swap) over the reference stacks. The testbench programs
    the VLAN entry (ingress and egress port members, the egress port untagged or not, the
    ingress port's default VID the case's VID for an untagged frame) and an ACL rule on the
    ingress port with a DSCP-rewrite profile. A retag (a VID translation) is not a rule of the
    VLAN table; the next hop's VLAN rewrite (rule 2) is among the routed cases above."""
    for name, tags, n_labels, kind in VLAN_TAGGINGS:
        for untagged in (1, 0):
            slot = n % SLOTS
            n += 1
            vid = c.rng.randrange(2, 16)
            dscp = c.rng.randrange(64) if (n % 2 == 0 and kind != L3_NONE) else None
            size = c.rng.choice((FRAME_MIN, c.rng.randrange(61, 300)))
            vtags = tuple((tpid, vid if i == 0 else v) for i, (tpid, v) in enumerate(tags))
            data = c.frame(vtags, n_labels, kind, slot, size, False)
            cfg = Settings(port=slot, dscp=dscp, vlan_table=(vid, untagged))
            c.add("rp_vt_%s_%s%s_%d" % (name, "untagged" if untagged else "tagged",
                                        "_dscp" if dscp is not None else "", size),
                  data, vtags, n_labels, kind, cfg, replay=True)
    for sname, tags, n_labels, kind, l3kw in STACKS[:5]:
        for ename, routed, kw in (("bridged", False, {}), ("mac", True, {}),
                                  ("vpush", True, dict(vlan_op=VLAN_PUSH)),
                                  ("vpop_mswap", True, dict(vlan_op=VLAN_POP,
                                                            mpls_op=MPLS_SWAP))):
            slot = n % SLOTS
            n += 1
            dscp = c.rng.randrange(64)
            size = c.rng.choice((FRAME_MIN, c.rng.randrange(61, 400)))
            data = c.frame(tags, n_labels, kind, slot, size, routed, **l3kw)
            cfg = dscp_cfg(c, slot, routed, dscp, kw)
            c.add("rp_dscp_%s_%s_%d" % (sname, ename, size), data, tags, n_labels, kind, cfg,
                  replay=True)
    return n


def dscp_cfg(c, slot, routed, dscp, kw):
    """Settings of a DSCP case: a routed copy with random next-hop fields and the edits of kw,
    or a bridged copy."""
    if not routed:
        return Settings(port=slot, dscp=dscp)
    cfg = routed_cfg(c, slot, dscp=dscp)
    randomize(c, cfg)
    for key, value in kw.items():
        setattr(cfg, key, value)
    return cfg


def dscp_cases(c, n):
    """Rule 7 on every stack, bridged and routed (with a length-changing edit and a swap), at
    60 bytes and a longer length; DSCP 0, 63, the received one and random ones; the IPv4
    checksum near its end-around carry; TTL 1 and 0 beside the rewrite; a non-IP copy."""
    for sname, tags, n_labels, kind, l3kw in STACKS:
        for ename, routed, kw in (("bridged", False, {}), ("mac", True, {}),
                                  ("vpush", True, dict(vlan_op=VLAN_PUSH)),
                                  ("vpop_mpush2", True, dict(vlan_op=VLAN_POP, mpls_op=MPLS_PUSH,
                                                             mpls_two=1)),
                                  ("mpop", True, dict(mpls_op=MPLS_POP)),
                                  ("mswap", True, dict(mpls_op=MPLS_SWAP))):
            for size in (FRAME_MIN, c.rng.randrange(61, 400)):
                slot = n % SLOTS
                n += 1
                dscp = c.rng.choice((0, 63, None, c.rng.randrange(64), c.rng.randrange(64)))
                data = c.frame(tags, n_labels, kind, slot, size, routed, **l3kw)
                if dscp is None:  # the received DSCP again: the checksum term is zero
                    hdr = 14 + 4 * (len(tags) + n_labels)
                    dscp = (data[hdr + 1] >> 2) if kind == L3_IPV4 else (
                        ((data[hdr] & 0x0F) << 2) | (data[hdr + 1] >> 6))
                cfg = dscp_cfg(c, slot, routed, dscp, kw)
                c.add("dscp_%s_%s_%d" % (sname, ename, size), data, tags, n_labels, kind, cfg)
    for target in (0x0000, 0x0001, 0x00FF, 0xFEFF, 0xFF00, 0xFFFE):
        for routed in (False, True):
            slot = n % SLOTS
            n += 1
            data = checksum_frame(c, slot, routed, target)
            dscp = c.rng.randrange(64)
            cfg = routed_cfg(c, slot, dscp=dscp) if routed else Settings(port=slot, dscp=dscp)
            c.add("dscp_csum%04x_%s" % (target, "rt" if routed else "br"), data, (), 0, L3_IPV4,
                  cfg)
    for ttl in (1, 0):
        slot = n % SLOTS
        n += 1
        cfg = routed_cfg(c, slot, dscp=c.rng.randrange(64))
        data = c.frame((), 0, L3_IPV4, slot, 60, True, ttl=ttl)
        c.add("dscp_ttl%d" % ttl, data, (), 0, L3_IPV4, cfg)
    slot = n % SLOTS
    cfg = Settings(port=slot, dscp=c.rng.randrange(64))
    data = c.frame(((0x8100, 8),), 1, L3_NONE, slot, 64, False)
    c.add("dscp_nonip", data, ((0x8100, 8),), 1, L3_NONE, cfg)
    return n + 1


def render(cases, command):
    lines = ["# edit_corpus.hex: packet-editor corpus of Itasca-ESW (generated, do not edit).",
             "# Generated by dv/corpus/gen_edit_corpus.py (scapy builds every input and every",
             "# edited frame, the IPv4 checksum computed by scapy); command: %s" % command,
             "# Per case: 'case <index> <name> <top> <slot>', then 'cfg <edit_idx> <next-hop",
             "# entry, 128 bits> <router MAC of the egress port> <untag_default> <default VID>",
             "# <VLAN tags> <MPLS labels> <L3 kind> <DSCP rewrite: 0 none, else 0x40 + DSCP>",
             "# <VLAN-table tagging: 0 none, else 0x2000 + 0x1000 * untagged member + VID>",
             "# <EDIT_CTRL: bit 0 mpls_ttl_uniform>',",
             "# then 'in <length>' and the input bytes,",
             "# then 'out <length>' and the expected bytes (all hex but index, top, slot and",
             "# lengths). The file ends with 'end <count>'."]
    for index, (name, top, cfg, hdr, data, out) in enumerate(cases):
        lines.append("case %d %s %d %d" % (index, name, top, cfg.port))
        lines.append("cfg %x %032x %012x %x %03x %x %x %x %x %x %x" % (
            cfg.edit_idx, cfg.entry() if cfg.edit_idx else 0, cfg.rmac, cfg.untag,
            cfg.default_vid, hdr[0], hdr[1], hdr[2], 0 if cfg.dscp is None else 0x40 | cfg.dscp,
            0 if cfg.vlan_table is None else
            0x2000 | (cfg.vlan_table[1] << 12) | cfg.vlan_table[0], cfg.uniform))
        lines.append("in %d" % len(data))
        lines += ita_corpus_file.hex_lines(data)
        lines.append("out %d" % len(out))
        lines += ita_corpus_file.hex_lines(out)
    lines.append("end %d" % len(cases))
    return "\n".join(lines) + "\n"


def main():
    return ita_corpus_file.main(
        __doc__, "dv/corpus/gen_edit_corpus.py", DEFAULT_OUT, lambda command: render(build_corpus(), command),
        "edit_corpus_check", "case", "cases")


if __name__ == "__main__":
    sys.exit(main())
