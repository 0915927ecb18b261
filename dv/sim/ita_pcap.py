#!/usr/bin/env python3
"""Converts between Ethernet pcap files and the frame files of the top-level test "sim".

A frame file holds one frame per line as hex bytes (no FCS, as on the block's streams).
  ita_pcap.py to-hex <in.pcap> <out.hex>   every frame of a pcap, in order
  ita_pcap.py to-pcap <dir>                every <dir>/egress_port<n>.hex to egress_port<n>.pcap
Uses scapy's pcap reader and writer (the frames are not dissected).
"""

import glob
import os
import sys

from scapy.all import RawPcapReader, RawPcapWriter  # pylint: disable=no-name-in-module
from scapy.error import Scapy_Exception

DLT_EN10MB = 1


def to_hex(pcap_path, hex_path):
    """Writes the frames of a pcap. The block takes Ethernet frames only: the frames of a pcap
    of another link type are written as "link <type> <hex>" lines, which the test records with
    that reason and does not send. A file that cannot be read ends the run with a message and
    exit status 1."""
    count = 0
    try:
        reader = RawPcapReader(pcap_path)
    except (OSError, ValueError, Scapy_Exception) as err:
        sys.stderr.write(f"ita_pcap: cannot read {pcap_path}: {err}\n")
        return 1
    with reader, open(hex_path, "w", encoding="ascii") as out:
        prefix = ""
        if reader.linktype != DLT_EN10MB:
            sys.stderr.write(f"ita_pcap: {pcap_path} has link type {reader.linktype}, "
                             f"not Ethernet ({DLT_EN10MB}): its frames are not sent\n")
            prefix = f"link {reader.linktype} "
        try:
            for frame, _meta in reader:
                out.write(prefix + frame.hex() + "\n")
                count += 1
        except (OSError, ValueError, EOFError, Scapy_Exception) as err:
            sys.stderr.write(f"ita_pcap: {pcap_path} is damaged after {count} frames: {err}\n")
            return 1
    print(f"ita_pcap: {count} frames from {pcap_path} to {hex_path}")
    return 0


def to_pcap(out_dir):
    for hex_path in sorted(glob.glob(os.path.join(out_dir, "egress_port*.hex"))):
        with open(hex_path, encoding="ascii") as src:
            frames = [bytes.fromhex(line.strip()) for line in src if line.strip()]
        pcap_path = hex_path[:-len(".hex")] + ".pcap"
        with RawPcapWriter(pcap_path, linktype=DLT_EN10MB) as writer:
            for frame in frames:
                writer.write(frame)
        print(f"ita_pcap: {len(frames)} frames to {pcap_path}")


def main(argv):
    if len(argv) == 4 and argv[1] == "to-hex":
        return to_hex(argv[2], argv[3])
    elif len(argv) == 3 and argv[1] == "to-pcap":
        to_pcap(argv[2])
    else:
        sys.stderr.write(__doc__)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
