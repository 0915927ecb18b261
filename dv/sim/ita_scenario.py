#!/usr/bin/env python3
"""Turns a scenario file (JSON) into the command file of the top-level test "sim".

  ita_scenario.py <scenario.json> <out.cmd> [<frame dir>]

A scenario sets up a run of the block and its traffic. The test applies the set-up through the
software driver over DPI-C, one command line after the other in the order below, keeps the
reference model in step, then sends the traffic of every port together. The keys and their
values are those of the integration chapter ("Simulation runs"); every key is optional, and any
other key is an error, so that a scenario never names a setting that the block does not have.
Values are checked here for their kind and range; the driver and the block check the rest (a
refused call fails the run, naming the command line).

The frames of each pcap are written to <frame dir> (default: beside <out.cmd>) as a frame file.
The command file starts with a comment naming this generator and its source.
"""

import ipaddress
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ita_pcap  # pylint: disable=wrong-import-position

MISS_POLICIES = {"trap": 0, "drop": 1, "flood": 2}
NH_ACTIONS = {"drop": 0, "forward": 1, "trap": 2, "group": 3}
VLAN_OPS = {"none": 0, "push": 1, "pop": 2, "rewrite": 3}
MPLS_OPS = {"none": 0, "push": 1, "pop": 2, "swap": 3}
FLOOD_MODES = {"all": 0, "port": 1, "vlan": 2}
# L3_CTRL bits (register reference).
L3_BITS = {"ipv4": 0, "ipv6": 1, "trap_ipv4_options": 2, "trap_router_ipv4": 3,
           "trap_router_ipv6": 4, "miss_trap": 5}
CHECKS = {"accounted": 0, "exact": 1}
KEYS = ["description", "check", "miss_policy", "ports", "learning", "aging", "mac_entries", "l3",
        "next_hops", "routes", "mcast_groups", "flooding", "mirror", "scheduler", "admission",
        "egress", "ingress_load", "traffic"]


class ScenarioError(Exception):
    pass


def need(item, key, kind, where, lo=None, hi=None):
    if key not in item:
        raise ScenarioError(f"{where}: '{key}' is missing")
    return check(item[key], kind, f"{where}.{key}", lo, hi)


def opt(item, key, kind, where, default, lo=None, hi=None):
    if key not in item:
        return default
    return check(item[key], kind, f"{where}.{key}", lo, hi)


def check(value, kind, where, lo, hi):
    if kind is bool and not isinstance(value, bool):
        raise ScenarioError(f"{where} must be true or false")
    if kind is int:
        if isinstance(value, bool) or not isinstance(value, int):
            raise ScenarioError(f"{where} must be a whole number")
        if (lo is not None and value < lo) or (hi is not None and value > hi):
            raise ScenarioError(f"{where} must be {lo} to {hi}")
    if kind is str and not isinstance(value, str):
        raise ScenarioError(f"{where} must be a string")
    if kind is list and not isinstance(value, list):
        raise ScenarioError(f"{where} must be a list")
    if kind is dict and not isinstance(value, dict):
        raise ScenarioError(f"{where} must be an object")
    return value


def only(item, keys, where):
    if not isinstance(item, dict):
        raise ScenarioError(f"{where} must be an object")
    extra = set(item) - set(keys)
    if extra:
        raise ScenarioError(f"{where}: unknown key(s) {sorted(extra)}")


def choice(item, key, table, where, default=None):
    if key not in item and default is not None:
        return table[default]
    value = need(item, key, str, where)
    if value not in table:
        raise ScenarioError(f"{where}.{key} must be one of {sorted(table)}")
    return table[value]


def mac_hex(text, where):
    parts = text.split(":") if isinstance(text, str) else []
    if len(parts) != 6 or not all(len(p) == 2 for p in parts):
        raise ScenarioError(f"{where}: MAC '{text}' is not of the form aa:bb:cc:dd:ee:ff")
    try:
        int("".join(parts), 16)
    except ValueError as err:
        raise ScenarioError(f"{where}: MAC '{text}' is not hexadecimal") from err
    return "".join(parts).lower()


def items(sc, key):
    return enumerate(check(sc.get(key, []), list, key, None, None))


def shaper_args(item, where):
    """ "shaper": {"rate_bps", "burst"} -> enable, rate, burst (0 0 0 without one)."""
    if "shaper" not in item:
        return "0 0 0"
    sh = item["shaper"]
    only(sh, {"rate_bps", "burst"}, f"{where}.shaper")
    return "1 {} {}".format(need(sh, "rate_bps", int, f"{where}.shaper", 1, 10**12),
                            need(sh, "burst", int, f"{where}.shaper", 1, 65535))


def set_up(sc, lines):
    """The set-up commands, in the order the test applies them."""
    if "check" in sc:
        lines.append(f"check {choice(sc, 'check', CHECKS, 'scenario')}")
    if "miss_policy" in sc:
        if sc["miss_policy"] not in MISS_POLICIES:
            raise ScenarioError(f"miss_policy must be one of {sorted(MISS_POLICIES)}")
        lines.append(f"miss_policy {MISS_POLICIES[sc['miss_policy']]}")
    for i, p in items(sc, "ports"):
        where = f"ports[{i}]"
        only(p, {"port", "enable", "learn", "default_vid", "untag_default"}, where)
        port = need(p, "port", int, where, 0, 8)
        lines.append("port {} {} {} {}".format(
            port, int(need(p, "enable", bool, where)), int(need(p, "learn", bool, where)),
            need(p, "default_vid", int, where, 1, 4094)))
        if "untag_default" in p:
            lines.append(f"edit_port {port} {int(need(p, 'untag_default', bool, where))}")
    for i, p in items(sc, "learning"):
        where = f"learning[{i}]"
        only(p, {"port", "learn", "move_trap", "limit"}, where)
        lines.append("learning {} {} {} {}".format(
            need(p, "port", int, where, 0, 8), int(need(p, "learn", bool, where)),
            int(opt(p, "move_trap", bool, where, False)),
            opt(p, "limit", int, where, 0xFFFF, 0, 0xFFFF)))
    if "aging" in sc:
        a = sc["aging"]
        only(a, {"enable", "seconds"}, "aging")
        lines.append("aging {} {}".format(int(need(a, "enable", bool, "aging")),
                                          need(a, "seconds", int, "aging", 0, 7036)))
    for i, m in items(sc, "mac_entries"):
        where = f"mac_entries[{i}]"
        only(m, {"vid", "mac", "port", "static", "group", "mirror"}, where)
        vid = need(m, "vid", int, where, 0, 4095)
        mac = mac_hex(need(m, "mac", str, where), where)
        static = int(opt(m, "static", bool, where, True))
        if "group" in m or "mirror" in m:
            group = opt(m, "group", int, where, -1, 0, 1023)
            port = 0 if group >= 0 else need(m, "port", int, where, 0, 8)
            lines.append("mac_action {} {} {} {} {} {} {}".format(
                vid, mac, port, static, int(group >= 0), max(group, 0),
                int(opt(m, "mirror", bool, where, False))))
        else:
            lines.append("mac {} {} {} {}".format(vid, mac, need(m, "port", int, where, 0, 8),
                                                 static))
    if "l3" in sc:
        l3 = sc["l3"]
        only(l3, set(L3_BITS) | {"router_ipv4", "router_ipv6", "router_macs"}, "l3")
        ctrl = 0
        for name, bit in L3_BITS.items():
            ctrl |= int(opt(l3, name, bool, "l3", False)) << bit
        v4 = ipaddress.IPv4Address(opt(l3, "router_ipv4", str, "l3", "0.0.0.0"))
        v6 = ipaddress.IPv6Address(opt(l3, "router_ipv6", str, "l3", "::"))
        for i, r in enumerate(check(l3.get("router_macs", []), list, "l3.router_macs", None,
                                    None)):
            where = f"l3.router_macs[{i}]"
            only(r, {"port", "mac"}, where)
            lines.append("router_mac {} {}".format(need(r, "port", int, where, 0, 8),
                                                   mac_hex(need(r, "mac", str, where), where)))
        lines.append(f"l3 {ctrl} {int(v4):08x} {int(v6):032x}")
    for i, n in items(sc, "next_hops"):
        lines.append(next_hop(n, f"next_hops[{i}]"))
    for i, r in items(sc, "routes"):
        where = f"routes[{i}]"
        only(r, {"prefix", "next_hop"}, where)
        try:
            net = ipaddress.ip_network(need(r, "prefix", str, where), strict=True)
        except ValueError as err:
            raise ScenarioError(f"{where}: {err}") from err
        v6 = net.version == 6
        if v6 and net.prefixlen > 64:
            raise ScenarioError(f"{where}: IPv6 prefixes are at most /64")
        key = int(net.network_address) >> 64 if v6 else int(net.network_address)
        lines.append("route {} {:016x} {} {}".format(int(v6), key, net.prefixlen,
                                                     need(r, "next_hop", int, where, 0, 4095)))
    for i, g in items(sc, "mcast_groups"):
        where = f"mcast_groups[{i}]"
        only(g, {"group", "prune", "members"}, where)
        group = need(g, "group", int, where, 0, 1023)
        lines.append(f"mcast_group {group} {int(opt(g, 'prune', bool, where, True))}")
        for k, mb in enumerate(check(g.get("members", []), list, where, None, None)):
            w = f"{where}.members[{k}]"
            only(mb, {"port", "queue", "edit"}, w)
            lines.append("mcast_member {} {} {} {}".format(
                group, need(mb, "port", int, w, 0, 8), need(mb, "queue", int, w, 0, 7),
                opt(mb, "edit", int, w, 0, 0, 4095)))
        lines.append(f"mcast_load {group}")
    if "flooding" in sc:
        f = sc["flooding"]
        only(f, {"mode", "broadcast", "ports"}, "flooding")
        lines.append("flood {} {}".format(choice(f, "mode", FLOOD_MODES, "flooding", "all"),
                                          int(opt(f, "broadcast", bool, "flooding", True))))
        for i, p in enumerate(check(f.get("ports", []), list, "flooding.ports", None, None)):
            where = f"flooding.ports[{i}]"
            only(p, {"port", "enable", "group"}, where)
            lines.append("flood_group {} {} {}".format(
                need(p, "port", int, where, 0, 8), int(need(p, "enable", bool, where)),
                need(p, "group", int, where, 0, 1023)))
    if "mirror" in sc:
        m = sc["mirror"]
        only(m, {"enable", "port", "queue", "ingress_ports"}, "mirror")
        mask = 0
        for p in check(m.get("ingress_ports", []), list, "mirror.ingress_ports", None, None):
            mask |= 1 << check(p, int, "mirror.ingress_ports[]", 0, 8)
        lines.append("mirror {} {} {} {}".format(
            int(opt(m, "enable", bool, "mirror", True)), need(m, "port", int, "mirror", 0, 8),
            opt(m, "queue", int, "mirror", 0, 0, 7), mask))
    if "scheduler" in sc:
        scheduler(sc["scheduler"], lines)
    if "admission" in sc:
        admission(sc["admission"], lines)
    if "ingress_load" in sc:
        lines.append(f"ingress_load {check(sc['ingress_load'], int, 'ingress_load', 1, 100)}")
    for i, e in items(sc, "egress"):
        where = f"egress[{i}]"
        only(e, {"port", "ready_pct", "pause"}, where)
        lines.append("egress {} {} {}".format(need(e, "port", int, where, 0, 8),
                                              need(e, "ready_pct", int, where, 1, 100),
                                              int(opt(e, "pause", bool, where, False))))


def next_hop(n, where):
    """nexthop <index> <action> <port> <vlan op> <vid> <pcp> <dei> <qinq> <mpls op> <two>
    <label0> <label1> <tc> <ttl set> <ttl> <destination MAC, or the group, 12 hex digits>"""
    only(n, {"index", "action", "port", "dmac", "group", "vlan", "mpls"}, where)
    index = need(n, "index", int, where, 0, 4095)
    action = choice(n, "action", NH_ACTIONS, where)
    if action == NH_ACTIONS["group"]:
        dmac = "{:012x}".format(need(n, "group", int, where, 0, 1023))
    else:
        dmac = mac_hex(opt(n, "dmac", str, where, "00:00:00:00:00:00"), where)
    vlan = n.get("vlan", {})
    only(vlan, {"op", "vid", "pcp", "dei", "qinq"}, f"{where}.vlan")
    mpls = n.get("mpls", {})
    only(mpls, {"op", "labels", "tc", "ttl"}, f"{where}.mpls")
    labels = check(mpls.get("labels", []), list, f"{where}.mpls.labels", None, None)
    if len(labels) > 2:
        raise ScenarioError(f"{where}.mpls.labels: at most two labels")
    for k, label in enumerate(labels):
        check(label, int, f"{where}.mpls.labels[{k}]", 0, (1 << 20) - 1)
    ttl = opt(mpls, "ttl", int, f"{where}.mpls", -1, 0, 255)
    return "nexthop {} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {}".format(
        index, action, opt(n, "port", int, where, 0, 0, 8),
        choice(vlan, "op", VLAN_OPS, f"{where}.vlan", "none"),
        opt(vlan, "vid", int, f"{where}.vlan", 0, 0, 4095),
        opt(vlan, "pcp", int, f"{where}.vlan", 0, 0, 7),
        int(opt(vlan, "dei", bool, f"{where}.vlan", False)),
        int(opt(vlan, "qinq", bool, f"{where}.vlan", False)),
        choice(mpls, "op", MPLS_OPS, f"{where}.mpls", "none"), int(len(labels) == 2),
        labels[0] if labels else 0, labels[1] if len(labels) == 2 else 0,
        opt(mpls, "tc", int, f"{where}.mpls", 0, 0, 7), int(ttl >= 0), max(ttl, 0), dmac)


def scheduler(s, lines):
    # Defaults: the registers' reset values.
    only(s, {"period", "shaper_overhead", "dwrr_overhead", "quantum_shift", "queues", "ports",
             "groups"}, "scheduler")
    lines.append("sched_config {} {} {} {}".format(
        opt(s, "period", int, "scheduler", 128, 8, 1023),
        opt(s, "shaper_overhead", int, "scheduler", 24, 0, 255),
        opt(s, "dwrr_overhead", int, "scheduler", 0, 0, 255),
        opt(s, "quantum_shift", int, "scheduler", 6, 0, 7)))
    for i, q in enumerate(check(s.get("queues", []), list, "scheduler.queues", None, None)):
        where = f"scheduler.queues[{i}]"
        only(q, {"port", "queue", "dwrr", "weight", "shaper"}, where)
        lines.append("sched_queue {} {} {} {} {}".format(
            need(q, "port", int, where, 0, 8), need(q, "queue", int, where, 0, 7),
            int(opt(q, "dwrr", bool, where, False)), opt(q, "weight", int, where, 1, 1, 127),
            shaper_args(q, where)))
    for i, p in enumerate(check(s.get("ports", []), list, "scheduler.ports", None, None)):
        where = f"scheduler.ports[{i}]"
        only(p, {"port", "shaper"}, where)
        lines.append("sched_port {} {}".format(need(p, "port", int, where, 0, 8),
                                               shaper_args(p, where)))
    for i, g in enumerate(check(s.get("groups", []), list, "scheduler.groups", None, None)):
        where = f"scheduler.groups[{i}]"
        only(g, {"port", "level", "shaper"}, where)
        lines.append("sched_group {} {} {}".format(need(g, "port", int, where, 0, 8),
                                                   need(g, "level", int, where, 0, 8),
                                                   shaper_args(g, where)))


def admission(a, lines):
    only(a, {"global_cells", "trap_cells", "ports", "queues"}, "admission")
    if "global_cells" in a or "trap_cells" in a:
        lines.append("adm_limits {} {}".format(
            opt(a, "global_cells", int, "admission", -1, 0, 32767),
            opt(a, "trap_cells", int, "admission", -1, 0, 32767)))
    for i, p in enumerate(check(a.get("ports", []), list, "admission.ports", None, None)):
        where = f"admission.ports[{i}]"
        only(p, {"port", "cells"}, where)
        lines.append("adm_port {} {}".format(need(p, "port", int, where, 0, 7),
                                             need(p, "cells", int, where, 0, 32767)))
    for i, q in enumerate(check(a.get("queues", []), list, "admission.queues", None, None)):
        where = f"admission.queues[{i}]"
        only(q, {"queue", "alpha", "min_cells"}, where)
        lines.append("adm_queue {} {} {}".format(need(q, "queue", int, where, 0, 7),
                                                 need(q, "alpha", int, where, 0, 15),
                                                 opt(q, "min_cells", int, where, 0, 0, 32767)))


def traffic(sc, base, frame_dir, lines):
    for i, t in items(sc, "traffic"):
        where = f"traffic[{i}]"
        only(t, {"port", "pcap", "random", "routed"}, where)
        port = need(t, "port", int, where, -1, 8)
        kinds = [k for k in ("pcap", "random", "routed") if k in t]
        if len(kinds) != 1:
            raise ScenarioError(f"{where}: give exactly one of 'pcap', 'random' and 'routed'")
        if "pcap" in t:
            pcap = os.path.join(base, need(t, "pcap", str, where))
            hex_path = os.path.join(frame_dir, f"traffic{i}.hex")
            if ita_pcap.to_hex(pcap, hex_path) != 0:
                raise ScenarioError(f"{where}: cannot use {pcap}")
            lines.append(f"pcap {port} {hex_path}")
        elif port < 0:
            raise ScenarioError(f"{where}: 'port' -1 spreads a pcap only")
        else:
            lines.append(f"{kinds[0]} {port} {need(t, kinds[0], int, where, 0, 1000000)}")


def convert(src, out_cmd, frame_dir):
    with open(src, encoding="utf-8") as fin:
        try:
            sc = json.load(fin)
        except json.JSONDecodeError as err:
            raise ScenarioError(f"{src}: not valid JSON: {err}") from err
    only(sc, KEYS, src)
    lines = [f"# generated by dv/sim/ita_scenario.py from {os.path.basename(src)}; do not edit"]
    set_up(sc, lines)
    traffic(sc, os.path.dirname(os.path.abspath(src)), frame_dir, lines)
    with open(out_cmd, "w", encoding="ascii") as fout:
        fout.write("\n".join(lines) + "\n")


def main(argv):
    if len(argv) not in (3, 4):
        sys.stderr.write(__doc__)
        return 2
    frame_dir = argv[3] if len(argv) == 4 else os.path.dirname(os.path.abspath(argv[2]))
    try:
        convert(argv[1], argv[2], frame_dir)
    except (OSError, ScenarioError) as err:
        sys.stderr.write(f"ita_scenario: {err}\n")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
