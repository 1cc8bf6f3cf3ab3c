#!/usr/bin/env python3
import sys
import zlib

from scapy.all import IP, TCP, UDP, Ether

BAD_FCS = {"K_BAD_FCS_TCP", "K_BAD_FCS_UDP6", "K_MAC_ERROR_BAD_FCS", "K_BAD_FCS_AND_IP"}
BAD_IP = {"K_BAD_IP_TCP", "K_BAD_IP_UDP", "K_BAD_IP_AND_L4", "K_BAD_FCS_AND_IP"}
BAD_L4 = {"K_BAD_L4_TCP4", "K_BAD_L4_UDP4", "K_BAD_L4_TCP6", "K_BAD_L4_UDP6", "K_BAD_IP_AND_L4"}
NO_L4_CHECK = {"K_TRUNC_V6_EXT", "K_TRUNC_TCP_OPTIONS", "K_IP_LEN_V4", "K_IP_LEN_V6",
               "K_FRAG_FIRST", "K_FRAG_LATER", "K_TRAILING_PAD", "K_TRAILING_PAD_FITS",
               "K_TRAILING_PAD_2K"}


def recomputed(packet, layer):
    copy = packet.copy()
    del copy[layer].chksum
    if layer is not IP and IP in copy:
        del copy[IP].chksum
    return Ether(bytes(copy))[layer].chksum


def check(kind, frame):
    problems = []
    fcs_good = zlib.crc32(frame[:-4]) == int.from_bytes(frame[-4:], "little")
    if fcs_good == (kind in BAD_FCS):
        problems.append("FCS")
    packet = Ether(frame[:-4])
    if IP in packet and kind != "K_TRUNC_TCP_OPTIONS":
        if (recomputed(packet, IP) == packet[IP].chksum) == (kind in BAD_IP):
            problems.append("IP checksum")
    if kind not in NO_L4_CHECK:
        for layer in (TCP, UDP):
            if layer in packet and not (layer is UDP and packet[UDP].chksum == 0):
                if (recomputed(packet, layer) == packet[layer].chksum) == (kind in BAD_L4):
                    problems.append(layer.__name__ + " checksum")
    return problems


# Frames come from tb_toe run with +dump=FILE, one "kind mac_error hex" line each.
failures = 0
lines = open(sys.argv[1]).read().split("\n")
for number, line in enumerate(filter(None, lines)):
    kind, _, data = line.split()
    problems = check(kind, bytes.fromhex(data))
    if problems:
        failures += 1
        print(f"frame {number} {kind}: {', '.join(problems)} wrong")
print(f"{len(list(filter(None, lines)))} frames, {failures} wrong")
sys.exit(1 if failures else 0)
