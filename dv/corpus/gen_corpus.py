#!/usr/bin/env python3
"""Directed header-parser corpus of Itasca-ESW, built and dissected with scapy.

Writes dv/tests/cases/parser_corpus.hex: every packet as bytes, followed by its expected parse
result. The packets are built with scapy; the expected result is scapy's dissection of the
frame (each header dissected by scapy at the offset where the header before it places it),
reduced to the parse result record by the result rules of the header parser chapter (checks,
stack limits, parse depth). For every packet without a malformed cause the generator also
checks that scapy's own dissection of the whole frame finds the same header sequence.

Stacks: the reference parser design's full, IPv4-only and simple-L2 stacks ("Design
Methodology of Configurable High Performance Packet Parser for FPGA", section V), every VLAN,
MPLS, IPv4 and IPv6 extension-header combination the parser supports, fragments, TCP and UDP,
frames past the parse depth (a third VLAN tag, MPLS label or extension header, a header past
the 128-byte window: not malformed), IPv4 headers with a bad checksum (scapy's checksum), and
malformed frames (truncated headers, bad IHL, bad version, bad lengths, extension headers and
L4 headers past the IP payload). The output is deterministic (fixed seed).

Usage: gen_corpus.py [--out FILE]   write the corpus
       gen_corpus.py --check [FILE]  regenerate and fail (exit 1) if FILE differs
"""

import os
import random
import sys

from scapy.all import (  # pylint: disable=no-name-in-module
    IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
    IPOption_NOP, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw, bind_layers, conf,
    load_contrib)
from scapy.utils import checksum as inet_checksum  # pylint: disable=no-name-in-module

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ita_corpus_file  # noqa: E402  pylint: disable=wrong-import-position

load_contrib("mpls")
from scapy.contrib.mpls import MPLS  # noqa: E402  pylint: disable=wrong-import-position

conf.verb = 0
# scapy binds the unicast MPLS ethertype only; the parser takes both.
bind_layers(Ether, MPLS, type=0x8848)
bind_layers(Dot1Q, MPLS, type=0x8847)
bind_layers(Dot1Q, MPLS, type=0x8848)
bind_layers(Dot1AD, MPLS, type=0x8847)
bind_layers(Dot1AD, MPLS, type=0x8848)
bind_layers(Dot1Q, Dot1AD, type=0x88A8)

DEFAULT_OUT = "dv/tests/cases/parser_corpus.hex"
SEED = 20261218

FRAME_MIN = 60
FRAME_MAX = 1522
DEPTH = 128
EXT_MAX = 2048  # (Hdr Ext Len + 1) * 8 at Hdr Ext Len 255
OFFSET_MAX = 255  # payload_offset saturates at the field's 8 bits

# ita_pres_e
PRES = {"ETH": 0, "VLAN0": 1, "VLAN1": 2, "MPLS0": 3, "MPLS1": 4, "IPV4": 5, "IPV6": 6,
        "EXT0": 7, "EXT1": 8, "TCP": 9, "UDP": 10}
# ita_malformed_e
MAL = {"NONE": 0, "TRUNCATED": 1, "IP_VERSION": 2, "IPV4_IHL": 3, "IP_LENGTH": 4,
       "L4_LENGTH": 5, "IPV6_EXT_LEN": 6, "L4_HEADER": 7}

VLAN_TPIDS = (0x8100, 0x88A8)
MPLS_TYPES = (0x8847, 0x8848)
EXT_KINDS = (0, 43, 44, 60)


def mac_int(text):
    return int(text.replace(":", ""), 16)


def ip_int(text):
    if ":" in text:
        import ipaddress  # pylint: disable=import-outside-toplevel
        return int(ipaddress.IPv6Address(text))
    a, b, c, d = (int(x) for x in text.split("."))
    return (a << 24) | (b << 16) | (c << 8) | d


class Result:
    """The fields of ita_parse_result_t that the frame determines."""

    FIELDS = ("presence", "hdr_offset", "payload_offset", "dmac", "smac", "ethertype",
              "vlan", "mpls", "src_ip", "dst_ip", "ip_proto", "ip_ttl", "ip_tos",
              "ipv4_checksum", "ip_length", "l4_src_port", "l4_dst_port", "tcp_flags",
              "malformed", "malformed_cause", "fragmented", "depth_exceeded",
              "ipv4_cksum_bad")

    def __init__(self):
        self.presence = 0
        self.hdr_offset = [0] * len(PRES)
        self.payload_offset = 0
        self.dmac = self.smac = self.ethertype = 0
        self.vlan = [[0, 0, 0, 0], [0, 0, 0, 0]]  # pcp, dei, vid, qinq
        self.mpls = [[0, 0, 0, 0], [0, 0, 0, 0]]  # label, tc, bos, ttl
        self.src_ip = self.dst_ip = 0
        self.ip_proto = self.ip_ttl = self.ip_tos = 0
        self.ipv4_checksum = self.ip_length = 0
        self.l4_src_port = self.l4_dst_port = self.tcp_flags = 0
        self.malformed = 0
        self.malformed_cause = 0
        self.fragmented = 0
        self.depth_exceeded = 0
        self.ipv4_cksum_bad = 0
        self.parsed = []  # header names in parse order (for the whole-frame cross-check)

    def present(self, name, off, length):
        self.presence |= 1 << PRES[name]
        self.hdr_offset[PRES[name]] = off
        self.payload_offset = off + length
        self.parsed.append(name)

    def fail(self, cause):
        self.malformed = 1
        self.malformed_cause = MAL[cause]

    def line(self):
        words = ["exp", "%03x" % self.presence]
        words += ["%02x" % o for o in self.hdr_offset]
        words += ["%02x" % min(self.payload_offset, OFFSET_MAX), "%012x" % self.dmac, "%012x" % self.smac,
                  "%04x" % self.ethertype]
        for pcp, dei, vid, qinq in self.vlan:
            words += ["%x" % pcp, "%x" % dei, "%03x" % vid, "%x" % qinq]
        for label, tc, bos, ttl in self.mpls:
            words += ["%05x" % label, "%x" % tc, "%x" % bos, "%02x" % ttl]
        words += ["%032x" % self.src_ip, "%032x" % self.dst_ip, "%02x" % self.ip_proto,
                  "%02x" % self.ip_ttl, "%02x" % self.ip_tos, "%04x" % self.ipv4_checksum,
                  "%04x" % self.ip_length, "%04x" % self.l4_src_port,
                  "%04x" % self.l4_dst_port, "%02x" % self.tcp_flags,
                  "%x" % self.malformed, "%x" % self.malformed_cause, "%x" % self.fragmented,
                  "%x" % self.depth_exceeded, "%x" % self.ipv4_cksum_bad]
        return " ".join(words)


def fixed_check(res, off, fixed, frame_len):
    """The two checks every header starts with; True when the header may be parsed."""
    if off + fixed > frame_len:
        res.fail("TRUNCATED")
        return False
    if off + fixed > DEPTH:
        res.depth_exceeded = 1
        return False
    return True


def next_by_ethertype(etype):
    if etype in VLAN_TPIDS:
        return "VLAN"
    if etype in MPLS_TYPES:
        return "MPLS"
    if etype == 0x0800:
        return "IPV4"
    if etype == 0x86DD:
        return "IPV6"
    return None


def next_by_ip_nh(nh, allow_ext):
    if allow_ext and nh in EXT_KINDS:
        return "EXT"
    if nh == 6:
        return "TCP"
    if nh == 17:
        return "UDP"
    return None


def dissect(frame):
    """Expected parse result of one frame: scapy field values, the chapter's result rules."""
    n = len(frame)
    res = Result()
    eth = Ether(frame)
    res.dmac = mac_int(eth.dst)
    res.smac = mac_int(eth.src)
    res.ethertype = eth.type
    res.present("ETH", 0, 14)
    hdr = next_by_ethertype(eth.type)
    code = eth.type
    off = 14
    ip_end = 0  # first byte after the IP datagram
    n_vlan = n_mpls = n_ext = 0
    while hdr is not None:
        if hdr == "VLAN":
            if not fixed_check(res, off, 4, n):
                break
            tag = Dot1Q(frame[off:off + 4])
            res.vlan[n_vlan] = [tag.prio, tag.dei, tag.vlan, int(code == 0x88A8)]
            res.ethertype = tag.type
            res.present("VLAN%d" % n_vlan, off, 4)
            n_vlan += 1
            off += 4
            code = tag.type
            hdr = next_by_ethertype(tag.type)
            if hdr == "VLAN" and n_vlan == 2:
                res.depth_exceeded = 1
                break
            if hdr == "MPLS" and n_mpls:
                hdr = None
        elif hdr == "MPLS":
            if not fixed_check(res, off, 4, n):
                break
            lbl = MPLS(frame[off:off + 4])
            res.mpls[n_mpls] = [lbl.label, lbl.cos, lbl.s, lbl.ttl]
            res.present("MPLS%d" % n_mpls, off, 4)
            n_mpls += 1
            off += 4
            if lbl.s == 0:
                if n_mpls == 2:
                    res.depth_exceeded = 1
                    break
                hdr = "MPLS"
            elif off + 1 > n:
                hdr = None
            else:
                nibble = frame[off] >> 4
                hdr = {4: "IPV4", 6: "IPV6"}.get(nibble)
        elif hdr == "IPV4":
            if not fixed_check(res, off, 20, n):
                break
            ip = IP(frame[off:])
            if ip.version != 4:
                res.fail("IP_VERSION")
                break
            if ip.ihl < 5:
                res.fail("IPV4_IHL")
                break
            if ip.len > n - off or ip.len < ip.ihl * 4:
                res.fail("IP_LENGTH")
                break
            res.ip_tos = ip.tos
            res.ip_length = ip.len
            res.ip_ttl = ip.ttl
            res.ip_proto = ip.proto
            res.ipv4_checksum = ip.chksum
            res.src_ip = ip_int(ip.src)
            res.dst_ip = ip_int(ip.dst)
            res.fragmented = int(bool(int(ip.flags) & 1) or ip.frag != 0)
            # scapy's Internet checksum over the whole header is zero when the header's is right.
            res.ipv4_cksum_bad = int(inet_checksum(frame[off:off + ip.ihl * 4]) != 0)
            ip_end = off + ip.len
            res.present("IPV4", off, ip.ihl * 4)
            off += ip.ihl * 4
            hdr = None if ip.frag != 0 else next_by_ip_nh(ip.proto, allow_ext=False)
            code = ip.proto
        elif hdr == "IPV6":
            if not fixed_check(res, off, 40, n):
                break
            ip6 = IPv6(frame[off:off + 40])
            if ip6.version != 6:
                res.fail("IP_VERSION")
                break
            if ip6.plen + 40 > n - off:
                res.fail("IP_LENGTH")
                break
            res.ip_tos = ip6.tc
            res.ip_length = ip6.plen
            res.ip_proto = ip6.nh
            res.ip_ttl = ip6.hlim
            res.src_ip = ip_int(ip6.src)
            res.dst_ip = ip_int(ip6.dst)
            ip_end = off + 40 + ip6.plen
            res.present("IPV6", off, 40)
            off += 40
            code = ip6.nh
            hdr = next_by_ip_nh(ip6.nh, allow_ext=True)
        elif hdr == "EXT":
            if not fixed_check(res, off, 8, n):
                break
            kind = code
            if kind == 44:
                ext = IPv6ExtHdrFragment(frame[off:off + 8])
                length = 8
            else:
                cls = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting,
                       60: IPv6ExtHdrDestOpt}[kind]
                ext = cls(frame[off:])
                length = (ext.len + 1) * 8
                assert length <= EXT_MAX
            if off + length > ip_end:
                res.fail("IPV6_EXT_LEN")
                break
            res.ip_proto = ext.nh
            res.present("EXT%d" % n_ext, off, length)
            n_ext += 1
            off += length
            code = ext.nh
            if kind == 44:
                res.fragmented = 1
                if ext.offset != 0:
                    break
            hdr = next_by_ip_nh(ext.nh, allow_ext=True)
            if hdr == "EXT" and n_ext == 2:
                res.depth_exceeded = 1
                break
        elif hdr == "TCP":
            if not fixed_check(res, off, 20, n):
                break
            tcp = TCP(frame[off:off + 20])
            if tcp.dataofs < 5:
                res.fail("L4_HEADER")
                break
            if off + tcp.dataofs * 4 > ip_end:
                res.fail("L4_LENGTH")
                break
            res.l4_src_port = tcp.sport
            res.l4_dst_port = tcp.dport
            res.tcp_flags = int(tcp.flags) & 0xFF  # byte 13
            res.present("TCP", off, tcp.dataofs * 4)
            break
        elif hdr == "UDP":
            if not fixed_check(res, off, 8, n):
                break
            udp = UDP(frame[off:off + 8])
            if udp.len < 8:
                res.fail("L4_HEADER")
                break
            # A first fragment's UDP length counts the whole datagram.
            if not res.fragmented and off + udp.len > ip_end:
                res.fail("L4_LENGTH")
                break
            res.l4_src_port = udp.sport
            res.l4_dst_port = udp.dport
            res.present("UDP", off, 8)
            break
    if not res.malformed:
        cross_check(frame, res)
    return res


SCAPY_NAMES = {Ether: "ETH", Dot1Q: "VLAN", Dot1AD: "VLAN", MPLS: "MPLS", IP: "IPV4",
               IPv6: "IPV6", IPv6ExtHdrHopByHop: "EXT", IPv6ExtHdrRouting: "EXT",
               IPv6ExtHdrFragment: "EXT", IPv6ExtHdrDestOpt: "EXT", TCP: "TCP", UDP: "UDP"}


def cross_check(frame, res):
    """scapy's whole-frame dissection must find the headers the chain parsed, in order."""
    names = []
    layer = Ether(frame)
    while layer is not None and layer.__class__ in SCAPY_NAMES:
        names.append(SCAPY_NAMES[layer.__class__])
        if layer.__class__ in (TCP, UDP):
            break
        layer = layer.payload if layer.payload else None
    want = [p.rstrip("01") for p in res.parsed]
    # scapy stops at the IP length fields (padding); the chain does not. Compare the prefix
    # scapy reached, which must be at least up to the L3 header.
    if names[:len(want)] != want[:len(names)] or len(names) < min(len(want), 2):
        raise SystemExit("scapy dissection %s disagrees with the chain %s for %s"
                         % (names, want, frame.hex()))


# ----------------------------------------------------------------------------------------------
# Packet construction
# ----------------------------------------------------------------------------------------------

class Builder:
    """Deterministic packet builder on one random generator."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.packets = []  # (name, bytes)

    def mac(self):
        value = self.rng.getrandbits(48) & ~(1 << 40)  # unicast
        return ":".join("%02x" % ((value >> (8 * i)) & 0xFF) for i in range(5, -1, -1))

    def ip4(self):
        return ".".join(str(self.rng.randrange(1, 255)) for _ in range(4))

    def ip6(self):
        value = self.rng.getrandbits(128)
        return ":".join("%x" % ((value >> (16 * i)) & 0xFFFF) for i in range(7, -1, -1))

    def payload(self, size):
        return Raw(bytes(self.rng.getrandbits(8) for _ in range(size)))

    def l2(self, tpids, n_mpls, l3_type):
        """Ethernet, VLAN tags with the given TPIDs, n_mpls labels; l3_type 4, 6 or None."""
        types = list(tpids)
        if n_mpls:
            types.append(self.rng.choice(MPLS_TYPES))
        else:
            types.append({4: 0x0800, 6: 0x86DD, None: 0x88B5}[l3_type])
        pkt = Ether(dst=self.mac(), src=self.mac(), type=types[0])
        for i in range(len(tpids)):
            cls = Dot1AD if tpids[i] == 0x88A8 else Dot1Q
            pkt = pkt / cls(prio=self.rng.randrange(8), dei=self.rng.randrange(2),
                            vlan=self.rng.randrange(4096), type=types[i + 1])
        for i in range(n_mpls):
            pkt = pkt / MPLS(label=self.rng.getrandbits(20), cos=self.rng.randrange(8),
                             s=int(i == n_mpls - 1), ttl=self.rng.randrange(1, 256))
        return pkt

    def ipv4(self, proto, ihl=5, **kw):
        fields = dict(src=self.ip4(), dst=self.ip4(), proto=proto, ttl=self.rng.randrange(1, 256),
                      tos=self.rng.getrandbits(8), id=self.rng.getrandbits(16))
        fields.update(kw)
        if ihl > 5:
            # Options of (IHL - 5) * 4 bytes: no-operation options.
            fields["options"] = [IPOption_NOP()] * ((ihl - 5) * 4)
        elif ihl < 5:
            fields["ihl"] = ihl
        return IP(**fields)

    def ipv6(self, nh, **kw):
        fields = dict(src=self.ip6(), dst=self.ip6(), nh=nh, hlim=self.rng.randrange(1, 256),
                      tc=self.rng.getrandbits(8), fl=self.rng.getrandbits(20))
        fields.update(kw)
        return IPv6(**fields)

    def ext(self, kind, nh, hdrlen=None, offset=0, m=0):
        if kind == 44:
            return IPv6ExtHdrFragment(nh=nh, offset=offset, m=m, id=self.rng.getrandbits(32))
        if kind == 43:
            # Type 0 routing header: Hdr Ext Len counts 8-byte units, two per address.
            if hdrlen is None:
                hdrlen = self.rng.choice((0, 2))
            assert hdrlen % 2 == 0
            return IPv6ExtHdrRouting(nh=nh, len=hdrlen, type=0, segleft=0,
                                     addresses=[self.ip6() for _ in range(hdrlen // 2)])
        if hdrlen is None:
            hdrlen = self.rng.randrange(4)
        pad = (hdrlen + 1) * 8 - 2
        cls = IPv6ExtHdrHopByHop if kind == 0 else IPv6ExtHdrDestOpt
        # PadN options fill the header (at most 256 bytes each, so that no byte is left over).
        options = []
        while pad > 0:
            chunk = min(pad, 256)
            options.append(PadN(optlen=chunk - 2, optdata=bytes(chunk - 2)))
            pad -= chunk
        return cls(nh=nh, len=hdrlen, options=options)

    def l4(self, kind, **kw):
        if kind == "TCP":
            fields = dict(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536),
                          flags=self.rng.getrandbits(8), seq=self.rng.getrandbits(32))
            fields.update(kw)
            return TCP(**fields)
        fields = dict(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536))
        fields.update(kw)
        return UDP(**fields)

    def add(self, name, pkt, size=None):
        """Appends one frame; pads (or cuts) it to size bytes, default the minimum."""
        frame = bytes(pkt)
        if size is None:
            size = max(FRAME_MIN, len(frame))
        if len(frame) < size:
            frame += bytes(self.rng.getrandbits(8) for _ in range(size - len(frame)))
        frame = frame[:size]
        assert FRAME_MIN <= len(frame) <= FRAME_MAX, (name, len(frame))
        self.packets.append((name, bytes(frame)))

    def size(self):
        """A frame size: mostly short (several words, shared-word packing), some long."""
        pick = self.rng.random()
        if pick < 0.5:
            return FRAME_MIN
        if pick < 0.9:
            return self.rng.randrange(FRAME_MIN, 260)
        return self.rng.randrange(260, FRAME_MAX + 1)


def stack(b, tpids, n_mpls, l3, exts, l4, size=None, name=None, body=16, ext_len=None,
          **l3kw):
    """Builds and adds one well-formed stack; l3 is 4, 6 or None, exts a list of kinds."""
    proto = {"TCP": 6, "UDP": 17, None: 59 if l3 == 6 else 1}[l4]
    pkt = b.l2(tpids, n_mpls, l3)
    if l3 == 4:
        pkt = pkt / b.ipv4(proto, **l3kw)
    elif l3 == 6:
        first = exts[0] if exts else proto
        pkt = pkt / b.ipv6(first, **l3kw)
        for i, kind in enumerate(exts):
            nh = exts[i + 1] if i + 1 < len(exts) else proto
            pkt = pkt / b.ext(kind, nh, hdrlen=ext_len)
    if l4:
        pkt = pkt / b.l4(l4)
    pkt = pkt / b.payload(body)
    if name is None:
        name = "v%s_m%d_ip%s_x%s_%s" % ("".join("q" if t == 0x88A8 else "c" for t in tpids)
                                         or "0", n_mpls, l3, "".join(str(k) for k in exts)
                                         or "0", l4)
    if size is None:
        size = b.size()
    frame = bytes(pkt)
    if size < len(frame):
        size = len(frame)
    b.add(name, fix_lengths(pkt, size), size)


def fix_lengths(pkt, size):
    """Rebuilds pkt so that its IP length fields cover the frame up to size bytes."""
    frame = bytes(pkt)
    extra = size - len(frame)
    if extra > 0:
        pkt = pkt / Raw(bytes(extra))
    return pkt


def build_corpus():
    b = Builder(SEED)
    # The reference parser design's three stacks, each with TCP and UDP and both L3 types.
    for l4 in ("TCP", "UDP"):
        for size in (None, FRAME_MIN, 128, 1518):
            stack(b, (0x8100, 0x8100), 2, 6, [0, 60], l4, size, "full_ipv6_" + l4, ext_len=0)
            stack(b, (0x88A8, 0x8100), 2, 4, [], l4, size, "full_ipv4_" + l4)
            stack(b, (0x8100, 0x88A8), 2, 4, [], l4, size, "ipv4only_" + l4)
            stack(b, (), 0, 4, [], l4, size, "simple_l2_ipv4_" + l4)
            stack(b, (), 0, 6, [43, 44], l4, size, "simple_l2_ipv6_" + l4, ext_len=2)
    # Every VLAN and TPID combination with every MPLS depth, over both L3 types.
    tpid_sets = [()] + [(t,) for t in VLAN_TPIDS] + [(t, u) for t in VLAN_TPIDS
                                                     for u in VLAN_TPIDS]
    for tpids in tpid_sets:
        for n_mpls in range(3):
            for l3 in (4, 6):
                for l4 in ("TCP", "UDP"):
                    stack(b, tpids, n_mpls, l3, [], l4)
    # IPv6 with 0-2 extension headers of every kind, over random L2 prefixes.
    ext_sets = [[]] + [[k] for k in EXT_KINDS] + [[k, j] for k in EXT_KINDS for j in EXT_KINDS]
    for exts in ext_sets:
        for l4 in ("TCP", "UDP"):
            tpids = b.rng.choice(tpid_sets)
            stack(b, tpids, b.rng.randrange(3), 6, exts, l4)
    # IPv4 with options (IHL 6..15), after every L2 depth.
    for ihl in range(6, 16):
        stack(b, b.rng.choice(tpid_sets), b.rng.randrange(3), 4, [], b.rng.choice(["TCP", "UDP"]),
              name="ipv4_ihl%d" % ihl, ihl=ihl)
    # Malformed: a TCP data offset of 6..15 without the option bytes in the IP payload.
    for doff in (6, 10, 15):
        pkt = b.l2((), 0, 4) / b.ipv4(6) / b.l4("TCP", dataofs=doff)
        b.add("mal_tcp_doff%d_past_ip" % doff, pkt, FRAME_MIN)
    # Chain ends that are not malformed.
    b.add("eth_arp", Ether(dst=b.mac(), src=b.mac(), type=0x0806) / b.payload(46))
    b.add("vlan_unknown", b.l2((0x8100,), 0, None) / b.payload(40))
    b.add("ipv4_icmp", b.l2((), 0, 4) / b.ipv4(1) / b.payload(30))
    b.add("ipv4_proto_hopopt", b.l2((), 0, 4) / b.ipv4(0) / b.payload(30))
    b.add("ipv4_proto_frag6", b.l2((), 0, 4) / b.ipv4(44) / b.payload(30))
    b.add("ipv6_no_next", b.l2((), 0, 6) / b.ipv6(59) / b.payload(20))
    b.add("ipv6_ext_no_next", b.l2((), 0, 6) / b.ipv6(60) / b.ext(60, 59) / b.payload(20))
    mpls_other = b.l2((), 1, None) / Raw(bytes([0x12]) + bytes(50))
    b.add("mpls_bos_not_ip", mpls_other)
    # Fragments.
    b.add("ipv4_first_frag_tcp", b.l2((), 0, 4) / b.ipv4(6, flags="MF") / b.l4("TCP") /
          b.payload(16))
    b.add("ipv4_first_frag_udp", b.l2((0x8100,), 1, 4) / b.ipv4(17, flags="MF") / b.l4("UDP") /
          b.payload(16))
    b.add("ipv4_mid_frag", b.l2((), 0, 4) / b.ipv4(6, flags="MF", frag=100) / b.payload(40))
    b.add("ipv4_last_frag", b.l2((0x88A8, 0x8100), 2, 4) / b.ipv4(17, frag=7) / b.payload(40))
    b.add("ipv6_first_frag", b.l2((), 0, 6) / b.ipv6(44) / b.ext(44, 6, m=1) / b.l4("TCP") /
          b.payload(16))
    b.add("ipv6_hbh_frag1_udp", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 44, hdrlen=0) /
          b.ext(44, 17, offset=1) / b.l4("UDP") / b.payload(16))
    b.add("ipv6_nonfirst_frag_ext", b.l2((0x8100,), 0, 6) / b.ipv6(44) /
          b.ext(44, 60, offset=3) / b.ext(60, 6) / b.payload(16))
    b.add("ipv6_frag_then_2ext", b.l2((), 0, 6) / b.ipv6(44) / b.ext(44, 0, offset=0, m=1) /
          b.ext(0, 60) / b.ext(60, 6) / b.l4("TCP") / b.payload(8))
    # Spec examples (header parser chapter, "Examples").
    b.add("ex_eth_ipv4_tcp", b.l2((), 0, 4) / b.ipv4(6) / b.l4("TCP") / b.payload(6))
    b.add("ex_v_v_m_m_ipv6_tcp", b.l2((0x8100, 0x8100), 2, 6) / b.ipv6(6) / b.l4("TCP") /
          b.payload(6))
    b.add("ex_three_vlan", b.l2((0x8100, 0x8100, 0x8100), 0, 4) / b.ipv4(6) / b.payload(30))
    b.add("ex_ipv4_version5", b.l2((), 0, 4) / b.ipv4(6, version=5) / b.l4("TCP"))
    b.add("ex_ipv6_tcp_60", b.l2((), 0, 6) / b.ipv6(6, plen=6) / b.l4("TCP"), FRAME_MIN)
    # Parse depth exceeded (not malformed): a third tag, label or extension header.
    b.add("depth_three_vlan_qinq", b.l2((0x88A8, 0x88A8, 0x8100), 0, 6) / b.ipv6(17) / b.l4("UDP"))
    b.add("depth_three_mpls", b.l2((), 3, 4) / b.ipv4(6) / b.l4("TCP"))
    b.add("depth_vlan_three_mpls", b.l2((0x8100,), 3, 6) / b.ipv6(6) / b.l4("TCP"))
    b.add("depth_three_ext", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 43, hdrlen=0) /
          b.ext(43, 60, hdrlen=0) / b.ext(60, 6, hdrlen=0) / b.l4("TCP"))
    # Malformed: bad version, IHL, lengths.
    b.add("mal_ipv4_version6", b.l2((0x8100,), 0, 4) / b.ipv4(17, version=6) / b.l4("UDP"))
    b.add("mal_ipv6_version4", b.l2((), 0, 6) / b.ipv6(17, version=4) / b.l4("UDP"))
    for ihl in (0, 4):
        b.add("mal_ipv4_ihl%d" % ihl, b.l2((), b.rng.randrange(3), 4) /
              b.ipv4(6, ihl=ihl) / b.l4("TCP") / b.payload(20))
    b.add("mal_ipv4_tl_long", b.l2((), 0, 4) / b.ipv4(6, len=47) / b.l4("TCP"), FRAME_MIN)
    b.add("mal_ipv4_tl_short", b.l2((), 0, 4) / b.ipv4(6, len=19) / b.l4("TCP"))
    b.add("mal_ipv4_tl_below_ihl", b.l2((0x8100,), 0, 4) / b.ipv4(6, ihl=8, len=28) /
          b.l4("TCP"))
    b.add("mal_ipv6_pl_long", b.l2((), 0, 6) / b.ipv6(17, plen=200) / b.l4("UDP"), 120)
    # Malformed: truncated headers (frames of 60 bytes cut inside a header).
    b.add("mal_trunc_ipv6", b.l2((0x8100, 0x8100), 2, 6) / b.ipv6(6) / b.l4("TCP"), FRAME_MIN)
    b.add("mal_trunc_tcp_ipv4", b.l2((0x8100, 0x88A8), 2, 4) / b.ipv4(6, len=30) /
          b.l4("TCP"), FRAME_MIN)
    b.add("mal_trunc_ext_hbh", b.l2((), 0, 6) / b.ipv6(0, plen=6) /
          b.ext(0, 17, hdrlen=0) / b.l4("UDP"), FRAME_MIN)
    b.add("mal_trunc_udp", b.l2((0x8100, 0x8100), 2, 4) / b.ipv4(17, ihl=6, len=30) /
          b.l4("UDP"), FRAME_MIN)
    b.add("mal_trunc_ext", b.l2((0x8100,), 0, 6) / b.ipv6(60, plen=2) / b.ext(60, 6, hdrlen=1),
          FRAME_MIN)
    # Malformed: TCP data offset and UDP length.
    for doff in (0, 4):
        b.add("mal_tcp_doff%d" % doff, b.l2((), 0, 6) / b.ipv6(6) / b.l4("TCP", dataofs=doff) /
              b.payload(8))
    b.add("mal_udp_len7", b.l2((0x88A8,), 1, 4) / b.ipv4(17) / b.l4("UDP", len=7))
    # Long extension headers: every length is parsed when its fixed part lies within the depth.
    b.add("ext_hdrlen4", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 6, hdrlen=4) / b.l4("TCP"))
    b.add("ext_routing40", b.l2((0x8100,), 0, 6) / b.ipv6(43) / b.ext(43, 17, hdrlen=4) /
          b.l4("UDP") / b.payload(8))
    b.add("ext_dstopt64_udp", b.l2((), 0, 6) / b.ipv6(60) / b.ext(60, 17, hdrlen=7) /
          b.l4("UDP"))
    # Parse depth exceeded: a header within the frame but past the 128-byte window.
    b.add("depth_ext264_tcp", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 6, hdrlen=32) /
          b.l4("TCP") / b.payload(8))
    # Malformed: extension headers past the IPv6 payload.
    b.add("mal_ext808_past_payload", b.l2((), 0, 6) / b.ipv6(0, plen=200) / b.ext(0, 6, hdrlen=100) /
          b.l4("TCP"), 300)
    b.add("mal_ext2048_past_payload", b.l2((0x88A8, 0x8100), 0, 6) / b.ipv6(60, plen=1400) /
          b.ext(60, 17, hdrlen=255) / b.l4("UDP"), FRAME_MAX)
    b.add("depth_tcp", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 60, hdrlen=3) /
          b.ext(60, 6, hdrlen=3) / b.l4("TCP") / b.payload(20))
    b.add("depth_udp_full", b.l2((0x8100, 0x8100), 2, 6) / b.ipv6(43) /
          b.ext(43, 60, hdrlen=2) / b.ext(60, 17, hdrlen=3) / b.l4("UDP") / b.payload(20))
    b.add("ok_depth_udp_120", b.l2((), 0, 6) / b.ipv6(0) / b.ext(0, 60, hdrlen=3) /
          b.ext(60, 17, hdrlen=2) / b.l4("UDP") / b.payload(20))
    b.add("depth_mpls3_ipv6", b.l2((0x8100, 0x88A8), 3, 6) / b.ipv6(17) / b.l4("UDP") /
          b.payload(12))
    b.add("depth_ext_tcp_window", b.l2((0x8100,), 0, 6) / b.ipv6(0) / b.ext(0, 6, hdrlen=8) /
          b.l4("TCP") / b.payload(30))
    b.add("mal_ext_past_payload", b.l2((), 0, 6) / b.ipv6(0, plen=8) / b.ext(0, 17, hdrlen=1) /
          b.l4("UDP"), 80)
    # Malformed: L4 headers past the IP payload.
    b.add("mal_udp_len_past_ipv4", b.l2((0x8100,), 0, 4) / b.ipv4(17) / b.l4("UDP", len=200) /
          b.payload(12))
    b.add("mal_udp_len_past_ipv6", b.l2((), 1, 6) / b.ipv6(17) / b.l4("UDP", len=40) /
          b.payload(12))
    b.add("mal_tcp_doff_past_ipv4", b.l2((), 0, 4) / b.ipv4(6, len=52) / b.l4("TCP", dataofs=9) /
          b.payload(40))
    b.add("tcp_doff8_options", b.l2((), 0, 4) / b.ipv4(6) /
          b.l4("TCP", options=[("NOP", None)] * 12) / b.payload(10))
    b.add("ipv4_first_frag_udp_long", b.l2((), 0, 4) / b.ipv4(17, flags="MF") /
          b.l4("UDP", len=1000) / b.payload(16))
    # IPv4 header checksum: wrong values (not malformed), with and without options.
    for i, (tpids, n_mpls, ihl) in enumerate((((), 0, 5), ((0x8100,), 0, 7),
                                             ((0x88A8, 0x8100), 2, 15), ((), 1, 5))):
        kind = b.rng.choice(("TCP", "UDP"))
        b.add("cksum_bad_%d" % i, b.l2(tpids, n_mpls, 4) /
              b.ipv4({"TCP": 6, "UDP": 17}[kind], ihl=ihl, chksum=b.rng.getrandbits(16)) /
              b.l4(kind) / b.payload(24))
    # Random well-formed stacks of random sizes (shared words at every lane in the testbench).
    for _ in range(120):
        l3 = b.rng.choice((4, 6))
        exts = [b.rng.choice(EXT_KINDS) for _ in range(b.rng.randrange(3))] if l3 == 6 else []
        stack(b, b.rng.choice(tpid_sets), b.rng.randrange(3), l3, exts,
              b.rng.choice(("TCP", "UDP", None)), name="random")
    return b.packets


def render(packets, command):
    lines = ["# parser_corpus.hex: header-parser corpus of Itasca-ESW (generated, do not edit).",
             "# Generated by dv/corpus/gen_corpus.py (scapy builds and dissects every frame);",
             "# command: %s" % command,
             "# Per packet: 'pkt <index> <name> <length>' then the frame bytes in hex, then",
             "# 'exp' and the expected parse result fields: presence, hdr_offset[0..10],",
             "# payload_offset, dmac, smac, ethertype, vlan[0..1] (pcp dei vid qinq),",
             "# mpls[0..1] (label tc bos ttl), src_ip, dst_ip, ip_proto, ip_ttl, ip_tos,",
             "# ipv4_checksum, ip_length, l4_src_port, l4_dst_port, tcp_flags, malformed,",
             "# malformed_cause, fragmented, depth_exceeded, ipv4_cksum_bad (all hex). The",
             "# file ends with 'end <count>'."]
    for index, (name, frame) in enumerate(packets):
        res = dissect(frame)
        lines.append("pkt %d %s %d" % (index, name, len(frame)))
        lines += ita_corpus_file.hex_lines(frame)
        lines.append(res.line())
    lines.append("end %d" % len(packets))
    return "\n".join(lines) + "\n"


def main():
    return ita_corpus_file.main(
        __doc__, "dv/corpus/gen_corpus.py", DEFAULT_OUT, lambda command: render(build_corpus(), command),
        "parser_corpus_check", "pkt", "packets")


if __name__ == "__main__":
    sys.exit(main())
