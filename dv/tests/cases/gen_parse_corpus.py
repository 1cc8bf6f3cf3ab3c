#!/usr/bin/env python3
import random
import struct
import sys
import zlib

from scapy.all import (ARP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption, IPv6, IPv6ExtHdrDestOpt,
                       IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw)

SEED = 8
COMMAND = "python3 dv/tests/cases/gen_parse_corpus.py"
DEFAULT_OUTPUT = "dv/tests/cases/parse_corpus.txt"

CLS_TCP, CLS_UDP, CLS_IPV4_FRAG, CLS_IP_OTHER, CLS_NON_IP = range(5)
MAX_EXT_BYTES = 128

MAC_LOCAL = "02:00:00:00:00:01"
MAC_REMOTE = "02:00:00:00:00:02"

DESC_FIELDS = [
    "port", "cls", "vlan_count", "outer_vid", "ipv6", "l3_offset", "l4_offset", "payload_offset",
    "ip_len", "payload_len", "ip_proto", "ip_id", "more_frags", "frag_offset",
    "tuple_port", "tuple_vlan_id", "tuple_ipv6", "remote_addr", "local_addr", "remote_port", "local_port",
    "seq", "ack", "word4", "data_offset", "flags", "window", "urgent", "mss_valid", "mss",
    "wscale_valid", "wscale", "sack_ok", "ts_valid", "ts_val", "ts_ecr", "sack_count",
    "sack0_left", "sack0_right", "sack1_left", "sack1_right", "sack2_left", "sack2_right",
    "sack3_left", "sack3_right", "option_error"]
VERDICT_FIELDS = ["frame_len", "fcs_ok", "ip_csum_ok", "l4_csum_ok", "len_ok", "truncated", "mac_error",
                  "l4_sum"]
CARE_FIELDS = ["care_desc", "care_l3", "care_l4_loc", "care_len", "care_csum", "care_sum"]


# CHECKSUMS

def ones_sum(data, start=0):
    total = start
    for i in range(0, len(data) - 1, 2):
        total += (data[i] << 8) | data[i + 1]
    if len(data) % 2:
        total += data[-1] << 8
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


# EXPECTED FIELDS

# Reads past the end of a truncated frame return zero. Only the needed header length decides there.
class Reader:

    def __init__(self, data):
        self.data = data

    def u8(self, offset):
        return self.data[offset] if offset < len(self.data) else 0

    def be(self, offset, size):
        value = 0
        for i in range(size):
            value = (value << 8) | self.u8(offset + i)
        return value


def parse_options(read, start, end, desc):
    offset = start
    blocks = 0
    while offset < end:
        kind = read.u8(offset)
        if kind == 0:
            return
        if kind == 1:
            offset += 1
            continue
        if offset + 1 >= end:
            desc["option_error"] = 1
            return
        length = read.u8(offset + 1)
        if length < 2 or offset + length > end:
            desc["option_error"] = 1
            return
        if kind == 2:
            if length != 4:
                desc["option_error"] = 1
                return
            desc["mss_valid"] = 1
            desc["mss"] = read.be(offset + 2, 2)
        elif kind == 3:
            if length != 3:
                desc["option_error"] = 1
                return
            desc["wscale_valid"] = 1
            desc["wscale"] = read.u8(offset + 2) & 0xF
        elif kind == 4:
            if length != 2:
                desc["option_error"] = 1
                return
            desc["sack_ok"] = 1
        elif kind == 5:
            if length not in (10, 18, 26, 34):
                desc["option_error"] = 1
                return
            blocks = (length - 2) // 8
            desc["sack_count"] = blocks
            for block in range(blocks):
                desc["sack%d_left" % block] = read.be(offset + 2 + 8 * block, 4)
                desc["sack%d_right" % block] = read.be(offset + 6 + 8 * block, 4)
        elif kind == 8:
            if length != 10:
                desc["option_error"] = 1
                return
            desc["ts_valid"] = 1
            desc["ts_val"] = read.be(offset + 2, 4)
            desc["ts_ecr"] = read.be(offset + 6, 4)
        offset += length


def expect(frame, port, mac_error):
    data = frame[:-4]
    read = Reader(data)
    desc = {name: 0 for name in DESC_FIELDS}
    verdict = {name: 0 for name in VERDICT_FIELDS}
    care = {name: 1 for name in CARE_FIELDS}
    desc["port"] = port

    verdict["frame_len"] = len(frame)
    verdict["fcs_ok"] = int(zlib.crc32(data) & 0xFFFFFFFF == struct.unpack("<I", frame[-4:])[0])
    verdict["mac_error"] = mac_error
    verdict["ip_csum_ok"] = 1
    verdict["l4_csum_ok"] = 1

    # L2
    ethertype = read.be(12, 2)
    l3 = 14
    vlans = 0
    third_tag = False
    while ethertype in (0x8100, 0x88A8):
        if vlans == 2:
            third_tag = True
            break
        if vlans == 0:
            desc["outer_vid"] = read.be(l3, 2) & 0xFFF
        vlans += 1
        ethertype = read.be(l3 + 2, 2)
        l3 += 4
    desc["vlan_count"] = vlans
    desc["l3_offset"] = l3
    needed = l3
    is_ip = False
    l4 = 0
    ip_len = 0
    proto = 0
    src = dst = 0

    # L3
    if third_tag or ethertype not in (0x0800, 0x86DD):
        desc["cls"] = CLS_NON_IP
    elif ethertype == 0x0800:
        version = read.u8(l3) >> 4
        ihl = read.u8(l3) & 0xF
        needed = l3 + 20
        if version != 4 or ihl < 5:
            desc["cls"] = CLS_IP_OTHER
            care["care_l3"] = 0
            care["care_len"] = 0
            care["care_csum"] = 0
        else:
            is_ip = True
            l4 = l3 + 4 * ihl
            needed = l4
            ip_len = read.be(l3 + 2, 2)
            proto = read.u8(l3 + 9)
            src = read.be(l3 + 12, 4)
            dst = read.be(l3 + 16, 4)
            desc["ip_id"] = read.be(l3 + 4, 2)
            desc["more_frags"] = (read.u8(l3 + 6) >> 5) & 1
            desc["frag_offset"] = read.be(l3 + 6, 2) & 0x1FFF
            verdict["ip_csum_ok"] = int(ones_sum(data[l3:l4]) == 0xFFFF)
            if desc["more_frags"] or desc["frag_offset"]:
                desc["cls"] = CLS_IPV4_FRAG
            elif proto == 6:
                desc["cls"] = CLS_TCP
            elif proto == 17:
                desc["cls"] = CLS_UDP
            else:
                desc["cls"] = CLS_IP_OTHER
    else:
        desc["ipv6"] = 1
        needed = l3 + 40
        if read.u8(l3) >> 4 != 6:
            desc["cls"] = CLS_IP_OTHER
            care["care_l3"] = 0
            care["care_len"] = 0
            care["care_csum"] = 0
        else:
            is_ip = True
            ip_len = 40 + read.be(l3 + 4, 2)
            src = read.be(l3 + 8, 16)
            dst = read.be(l3 + 24, 16)
            next_header = read.u8(l3 + 6)
            offset = l3 + 40
            ext_bytes = 0
            stopped = False
            first = True
            while (next_header == 0 and first) or next_header in (43, 60):
                length = (read.u8(offset + 1) + 1) * 8
                if ext_bytes + length > MAX_EXT_BYTES or (next_header == 43 and read.u8(offset + 3) != 0):
                    stopped = True
                    break
                needed = offset + length
                next_header = read.u8(offset)
                offset += length
                ext_bytes += length
                first = False
            if next_header == 44:
                stopped = True
            l4 = offset
            needed = max(needed, l4)
            proto = next_header
            if stopped:
                desc["cls"] = CLS_IP_OTHER
                care["care_l4_loc"] = 0
            elif proto == 6:
                desc["cls"] = CLS_TCP
            elif proto == 17:
                desc["cls"] = CLS_UDP
            else:
                desc["cls"] = CLS_IP_OTHER

    if is_ip:
        desc["ip_len"] = ip_len
        desc["ip_proto"] = proto
        desc["l4_offset"] = l4

    # L4
    if desc["cls"] == CLS_TCP:
        data_offset = read.u8(l4 + 12) >> 4
        needed = l4 + 20
        if data_offset < 5:
            desc["cls"] = CLS_IP_OTHER
        else:
            needed = l4 + 4 * data_offset
            desc["seq"] = read.be(l4 + 4, 4)
            desc["ack"] = read.be(l4 + 8, 4)
            desc["word4"] = read.be(l4 + 12, 4)
            desc["data_offset"] = data_offset
            desc["flags"] = read.be(l4 + 12, 2) & 0x1FF
            desc["window"] = read.be(l4 + 14, 2)
            desc["urgent"] = read.be(l4 + 18, 2)
            desc["payload_offset"] = l4 + 4 * data_offset
            desc["payload_len"] = ip_len - (l4 - l3) - 4 * data_offset
            parse_options(read, l4 + 20, l4 + 4 * data_offset, desc)
    elif desc["cls"] == CLS_UDP:
        needed = l4 + 8
        desc["payload_offset"] = l4 + 8
        desc["payload_len"] = ip_len - (l4 - l3) - 8
    if desc["cls"] in (CLS_TCP, CLS_UDP):
        desc["tuple_port"] = port
        desc["tuple_vlan_id"] = desc["outer_vid"]
        desc["tuple_ipv6"] = desc["ipv6"]
        desc["remote_addr"] = src
        desc["local_addr"] = dst
        desc["remote_port"] = read.be(l4, 2)
        desc["local_port"] = read.be(l4 + 2, 2)

    # Truncation is only tested where counting the FCS bytes or not gives the same answer.
    if len(data) < needed <= len(frame):
        raise ValueError("frame ends inside the FCS bytes of its header")
    truncated = len(data) < needed
    verdict["truncated"] = int(truncated)

    # VERDICT
    datagram_end = l3 + ip_len
    fits = is_ip and datagram_end <= len(data)
    verdict["len_ok"] = int(len(frame) >= 64 and (not is_ip or fits))
    if desc["cls"] in (CLS_TCP, CLS_UDP, CLS_IPV4_FRAG):
        segment = data[l4:datagram_end]
        verdict["l4_sum"] = ones_sum(segment)
        care["care_sum"] = int(fits and l4 <= datagram_end and not truncated)
    if desc["cls"] in (CLS_TCP, CLS_UDP):
        length = ip_len - (l4 - l3)
        if desc["ipv6"]:
            pseudo = ones_sum(struct.pack(">16s16sII", src.to_bytes(16, "big"), dst.to_bytes(16, "big"),
                                          length, proto))
        else:
            pseudo = ones_sum(struct.pack(">IIHH", src, dst, proto, length))
        good = ones_sum(data[l4:datagram_end], pseudo) == 0xFFFF
        if desc["cls"] == CLS_UDP and not desc["ipv6"] and read.be(l4 + 6, 2) == 0:
            good = True
        verdict["l4_csum_ok"] = int(good)
    if truncated or not verdict["len_ok"]:
        care["care_csum"] = 0
    if truncated:
        care["care_desc"] = 0
        care["care_sum"] = 0
    return desc, verdict, care


# FRAME BUILDING

class Corpus:
    def __init__(self):
        self.random = random.Random(SEED)
        self.frames = []

    def add(self, packet, name, pad_to=60, truncate=None, bad_fcs=False, error=0, back_to_back=0,
            pad_byte=None):
        data = bytes(packet)
        if truncate is not None:
            data = data[:truncate]
        if len(data) < pad_to:
            fill = bytes(self.random.randrange(256) for _ in range(pad_to - len(data))) \
                if pad_byte is None else bytes([pad_byte]) * (pad_to - len(data))
            data += fill
        frame = data + fcs(data)
        if bad_fcs:
            frame = frame[:-4] + bytes([frame[-4] ^ 0x01]) + frame[-3:]
        try:
            expect(frame, 0, error)
        except ValueError:
            return False
        port = self.random.randrange(4)
        self.frames.append((name, port, error, back_to_back, frame))
        return True

    def write(self, path):
        with open(path, "w") as out:
            out.write("# Generated by %s (seed %d). Do not edit.\n" % (COMMAND, SEED))
            out.write("# Frame bytes are in wire order and end with the FCS. Expected descriptor and verdict\n")
            out.write("# fields follow in hex, zero when not listed. A care_ field of 0 leaves that group out\n")
            out.write("# of the comparison. Ports are for the four-port build; a one-port build uses port 0.\n")
            out.write("# b2b 1 sends the frame without idle cycles before it, b2b 2 also marks the line-rate section.\n")
            for index, (name, port, error, back_to_back, frame) in enumerate(self.frames):
                desc, verdict, care = expect(frame, port, error)
                out.write("frame %d %s\n" % (index, name))
                out.write("error %d\nb2b %d\nbytes %d\n" % (error, back_to_back, len(frame)))
                for offset in range(0, len(frame), 32):
                    out.write("data %s\n" % frame[offset:offset + 32].hex())
                for group in (desc, verdict):
                    for key, value in group.items():
                        if value:
                            out.write("%s %x\n" % (key, value))
                for key, value in care.items():
                    if not value:
                        out.write("%s 0\n" % key)
                out.write("end\n")


def ether(*tags, ethertype=None):
    layer = Ether(dst=MAC_LOCAL, src=MAC_REMOTE)
    for tpid, vid in tags:
        layer = layer / (Dot1Q(vlan=vid, prio=vid % 8) if tpid == 0x8100 else Dot1AD(vlan=vid, prio=vid % 8))
    if ethertype is not None:
        layer.lastlayer().type = ethertype
    return layer


def ipv4(**fields):
    fields.setdefault("src", "192.0.2.10")
    fields.setdefault("dst", "198.51.100.20")
    fields.setdefault("id", 0x1234)
    fields.setdefault("flags", "DF")
    return IP(**fields)


def ipv6(**fields):
    fields.setdefault("src", "2001:db8:1::10")
    fields.setdefault("dst", "2001:db8:2::20")
    return IPv6(**fields)


def payload(corpus, length):
    return Raw(bytes(corpus.random.randrange(256) for _ in range(length)))


def tcp(corpus, options=b"", flags="A", **fields):
    padded = options + b"\x00" * (-len(options) % 4)
    fields.setdefault("sport", corpus.random.randrange(1024, 65536))
    fields.setdefault("dport", 4420)
    fields.setdefault("seq", corpus.random.getrandbits(32))
    fields.setdefault("ack", corpus.random.getrandbits(32))
    fields.setdefault("window", corpus.random.randrange(65536))
    fields.setdefault("dataofs", 5 + len(padded) // 4)
    header = TCP(flags=flags, **fields)
    return header / Raw(padded) if padded else header


def udp(corpus, **fields):
    fields.setdefault("sport", corpus.random.randrange(1024, 65536))
    fields.setdefault("dport", 4791)
    return UDP(**fields)


# TCP OPTIONS

def opt_mss(value):
    return struct.pack(">BBH", 2, 4, value)


def opt_ws(shift):
    return bytes([3, 3, shift])


def opt_sack_ok():
    return b"\x04\x02"


def opt_ts(value, echo):
    return struct.pack(">BBII", 8, 10, value, echo)


def opt_sack(corpus, blocks):
    body = b""
    for _ in range(blocks):
        left = corpus.random.getrandbits(32)
        body += struct.pack(">II", left, (left + corpus.random.randrange(1, 65536)) & 0xFFFFFFFF)
    return bytes([5, 2 + 8 * blocks]) + body


def option_sets(corpus):
    ts = opt_ts(corpus.random.getrandbits(32), corpus.random.getrandbits(32))
    return [
        ("mss", opt_mss(1460)),
        ("ws", opt_ws(7)),
        ("sackok", b"\x01\x01" + opt_sack_ok()),
        ("ts", b"\x01\x01" + ts),
        ("syn_set", opt_mss(8960) + opt_sack_ok() + ts + b"\x01" + opt_ws(14)),
        ("sack1", b"\x01\x01" + opt_sack(corpus, 1)),
        ("sack2", b"\x01\x01" + opt_sack(corpus, 2)),
        ("sack3", b"\x01\x01" + opt_sack(corpus, 3)),
        ("sack4", b"\x01\x01" + opt_sack(corpus, 4)),
        ("ts_sack3", b"\x01\x01" + ts + b"\x01\x01" + opt_sack(corpus, 3)),
        ("nop_eol", b"\x01\x01\x01\x00"),
        ("eol_then_junk", opt_mss(536) + b"\x00" + b"\x05\x01\x02\x03"),
        ("unknown_kinds", bytes([30, 6, 1, 2, 3, 4]) + opt_mss(1400) + bytes([254, 4, 0xF9, 0x89]) + opt_ws(3)),
        ("unknown_len2", bytes([99, 2]) + opt_sack_ok()),
        ("len_zero", opt_mss(1200) + bytes([30, 0, 0, 0])),
        ("len_one", opt_ws(2) + bytes([77, 1, 0, 0])),
        ("mss_len3", bytes([2, 3, 5, 1])),
        ("ws_len4", opt_mss(1000) + bytes([3, 4, 1, 1])),
        ("sackok_len3", bytes([4, 3, 0, 1])),
        ("sack_len12", opt_mss(9000) + bytes([5, 12]) + bytes(10)),
        ("sack_len2", bytes([5, 2, 1, 1])),
        ("ts_len8", opt_ws(5) + bytes([8, 8]) + bytes(6)),
        ("ts_past_end", opt_mss(1460) + b"\x01\x01\x01\x01" + bytes([8, 10, 1, 2, 3, 4])),
        ("kind_last_byte", b"\x01\x01\x01" + opt_mss(1300) + b"\x01\x01\x01\x01\x02"),
        ("unknown_past_end", opt_sack_ok() + bytes([200, 12, 0, 0, 0, 0])),
    ]


# CORPUS CONTENT

def build(corpus):
    rnd = corpus.random
    tag_sets = [(), ((0x8100, 100),), ((0x88A8, 4094), (0x8100, 7)), ((0x8100, 1), (0x8100, 2))]

    # L2 variants
    for tags in tag_sets:
        label = "_".join("%x" % tpid for tpid, _ in tags) or "untagged"
        corpus.add(ether(*tags) / ipv4() / tcp(corpus) / payload(corpus, 40), "%s_ipv4_tcp" % label)
        corpus.add(ether(*tags) / ipv6() / udp(corpus) / payload(corpus, 30), "%s_ipv6_udp" % label)
    corpus.add(ether((0x8100, 10), (0x88A8, 20), (0x8100, 30)) / ipv4() / tcp(corpus) / payload(corpus, 60),
               "third_tag")
    corpus.add(ether((0x88A8, 11), (0x88A8, 12), (0x88A8, 13)) / ipv6() / tcp(corpus) / payload(corpus, 20),
               "third_tag_88a8")
    corpus.add(ether() / ARP(hwsrc=MAC_REMOTE, psrc="192.0.2.10", pdst="192.0.2.1"), "arp")
    corpus.add(ether((0x8100, 300)) / ARP(op=2, hwsrc=MAC_REMOTE, psrc="192.0.2.10", pdst="192.0.2.1"),
               "arp_vlan")
    corpus.add(ether(ethertype=0x88CC) / payload(corpus, 80), "lldp_like")
    corpus.add(ether((0x8100, 5), ethertype=0x8847) / payload(corpus, 100), "mpls_vlan")

    # IPv4 header lengths
    for ihl in range(5, 16):
        count = 4 * (ihl - 5)
        options = [IPOption(b"\x01" * (count - 1) + b"\x00")] if count else []
        for proto in ("tcp", "udp"):
            l4 = tcp(corpus) if proto == "tcp" else udp(corpus)
            corpus.add(ether() / ipv4(options=options) / l4 / payload(corpus, rnd.randrange(1, 200)),
                       "ipv4_ihl%d_%s" % (ihl, proto))
    corpus.add(ether() / ipv4(options=[IPOption(b"\x94\x04\x00\x00")]) / tcp(corpus) / payload(corpus, 10),
               "ipv4_router_alert")
    for ihl in (0, 3, 4):
        frame = bytearray(bytes(ether() / ipv4() / tcp(corpus) / payload(corpus, 80)))
        frame[14] = 0x40 | ihl
        corpus.add(frame, "ipv4_bad_ihl%d" % ihl)
    for version in (5, 6):
        frame = bytearray(bytes(ether() / ipv4() / tcp(corpus) / payload(corpus, 80)))
        frame[14] = (version << 4) | 5
        corpus.add(frame, "ipv4_ethertype_version%d" % version)
    frame = bytearray(bytes(ether() / ipv6() / tcp(corpus) / payload(corpus, 60)))
    frame[14] = 0x40 | (frame[14] & 0xF)
    corpus.add(frame, "ipv6_ethertype_version4")
    corpus.add(ether() / ipv4(proto=1) / payload(corpus, 56), "ipv4_icmp")
    corpus.add(ether((0x8100, 9)) / ipv4(proto=47, options=[IPOption(b"\x01\x01\x01\x00")]) /
               payload(corpus, 70), "ipv4_gre_options")

    # IPv4 fragments
    for tags in tag_sets[:3]:
        datagram = bytes(tcp(corpus) / payload(corpus, 100 + rnd.randrange(200)))
        ident = rnd.randrange(65536)
        corpus.add(ether(*tags) / ipv4(id=ident, flags="MF", frag=0, proto=6) / Raw(datagram[:64]),
                   "frag_first_tags%d" % len(tags))
        corpus.add(ether(*tags) / ipv4(id=ident, flags="MF", frag=8, proto=6) / Raw(datagram[64:96]),
                   "frag_middle_tags%d" % len(tags))
        corpus.add(ether(*tags) / ipv4(id=ident, flags=0, frag=12, proto=6) / Raw(datagram[96:]),
                   "frag_last_tags%d" % len(tags))
    datagram = bytes(udp(corpus) / payload(corpus, 1500))
    corpus.add(ether() / ipv4(id=77, flags="MF", frag=0, proto=17, options=[IPOption(b"\x01" * 7 + b"\x00")]) /
               Raw(datagram[:1400]), "frag_first_udp_options")
    corpus.add(ether() / ipv4(id=77, flags=0, frag=175, proto=17) / Raw(datagram[1400:]), "frag_last_udp")
    corpus.add(ether() / ipv4(id=78, flags="MF", frag=8191, proto=6) / payload(corpus, 45), "frag_max_offset")
    corpus.add(ether() / ipv4(id=79, flags="MF", frag=3, proto=6) / payload(corpus, 7), "frag_odd_length")
    corpus.add(ether() / ipv4(id=80, flags=0, frag=40, proto=1) / payload(corpus, 20), "frag_icmp_last")

    # IPv6 extension chains
    def hbh(size):
        return IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * (size - 4))])

    def dst_opt(size):
        return IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\x00" * (size - 4))])

    chains = [
        ("hbh", [hbh(8)]),
        ("hbh_rh0_dst", [hbh(8), IPv6ExtHdrRouting(addresses=[], segleft=0), dst_opt(16)]),
        ("rh_addr_segleft0", [IPv6ExtHdrRouting(addresses=["2001:db8:9::1"], segleft=0)]),
        ("dst_dst", [dst_opt(24), dst_opt(8)]),
        ("ext128", [hbh(64), dst_opt(64)]),
        ("ext128_three", [hbh(40), IPv6ExtHdrRouting(addresses=["2001:db8:9::2"] * 2, segleft=0), dst_opt(48)]),
    ]
    for name, chain in chains:
        for proto in ("tcp", "udp"):
            packet = ipv6()
            for header in chain:
                packet = packet / header
            l4 = tcp(corpus, opt_mss(1440) + opt_sack_ok()) if proto == "tcp" else udp(corpus)
            corpus.add(ether() / packet / l4 / payload(corpus, rnd.randrange(1, 300)), "ipv6_%s_%s" % (name, proto))
    corpus.add(ether((0x88A8, 33), (0x8100, 44)) / ipv6() / hbh(64) / dst_opt(64) /
               tcp(corpus, b"\x01\x01" + opt_sack(corpus, 4) + b"\x01\x01") / payload(corpus, 17),
               "ipv6_ext128_tags2_tcp60")
    stops = [
        ("rh_segleft1", [IPv6ExtHdrRouting(addresses=["2001:db8:9::1"], segleft=1)]),
        ("hbh_rh_segleft2", [hbh(8), IPv6ExtHdrRouting(addresses=["2001:db8:9::1"] * 2, segleft=2)]),
        ("frag_hdr", [IPv6ExtHdrFragment(offset=0, m=1, id=99)]),
        ("dst_frag_hdr", [dst_opt(8), IPv6ExtHdrFragment(offset=10, m=0, id=99)]),
        ("ext136", [hbh(64), dst_opt(72)]),
        ("ext_over_one_header", [dst_opt(136)]),
    ]
    for name, chain in stops:
        packet = ipv6()
        for header in chain:
            packet = packet / header
        corpus.add(ether() / packet / tcp(corpus) / payload(corpus, 50), "ipv6_%s" % name)
    corpus.add(ether() / ipv6() / dst_opt(8) / hbh(8) / tcp(corpus) / payload(corpus, 10), "ipv6_late_hbh")
    corpus.add(ether() / ipv6(nh=58) / payload(corpus, 40), "ipv6_icmp")
    corpus.add(ether() / ipv6() / dst_opt(16) / IPv6ExtHdrDestOpt(nh=59) / payload(corpus, 8), "ipv6_no_next")

    # TCP options
    for name, options in option_sets(corpus):
        corpus.add(ether() / ipv4() / tcp(corpus, options) / payload(corpus, rnd.randrange(0, 64)),
                   "ipv4_tcp_opt_%s" % name)
        corpus.add(ether((0x8100, 55)) / ipv6() / tcp(corpus, options, flags="PA") / payload(corpus, 33),
                   "ipv6_tcp_opt_%s" % name)
    for flags in ("S", "SA", "F", "R", "FPAUEC", "UA"):
        corpus.add(ether() / ipv4() / tcp(corpus, flags=flags, urgptr=rnd.randrange(65536)) / payload(corpus, 9),
                   "ipv4_tcp_flags_%s" % flags)
    corpus.add(ether() / ipv4() / tcp(corpus, opt_ws(1), flags="NA") / payload(corpus, 12), "ipv4_tcp_flags_NA")
    for offset in (0, 4):
        frame = bytearray(bytes(ether() / ipv4() / tcp(corpus) / payload(corpus, 60)))
        frame[14 + 20 + 12] = (offset << 4)
        corpus.add(frame, "ipv4_tcp_data_offset%d" % offset)
    corpus.add(ether() / ipv4() / tcp(corpus, bytes(40)) / payload(corpus, 60), "ipv4_tcp_eol_options40")

    # UDP
    corpus.add(ether() / ipv4() / udp(corpus, chksum=0) / payload(corpus, 40), "ipv4_udp_csum0")
    corpus.add(ether() / ipv6() / udp(corpus, chksum=0) / payload(corpus, 40), "ipv6_udp_csum0")
    corpus.add(ether() / ipv4() / udp(corpus) / payload(corpus, 0), "ipv4_udp_empty")
    corpus.add(ether() / ipv4() / udp(corpus) / payload(corpus, 1), "ipv4_udp_odd1")
    corpus.add(ether() / ipv6() / udp(corpus) / payload(corpus, 333), "ipv6_udp_odd")

    # Checksum and FCS errors
    for tags in tag_sets[:2]:
        for proto in ("tcp", "udp"):
            l4 = tcp(corpus) if proto == "tcp" else udp(corpus)
            corpus.add(ether(*tags) / ipv4() / l4 / payload(corpus, 80), "bad_fcs_ipv4_%s" % proto, bad_fcs=True)
            corpus.add(ether(*tags) / ipv4(chksum=rnd.randrange(65536)) / l4 / payload(corpus, 80),
                       "bad_ip_csum_%s" % proto)
            corpus.add(ether(*tags) / ipv4() / (tcp(corpus, chksum=0xBEEF) if proto == "tcp" else
                                               udp(corpus, chksum=0xBEEF)) / payload(corpus, 80),
                       "bad_l4_csum_ipv4_%s" % proto)
            corpus.add(ether(*tags) / ipv6() / (tcp(corpus, chksum=0x1234) if proto == "tcp" else
                                               udp(corpus, chksum=0x1234)) / payload(corpus, 80),
                       "bad_l4_csum_ipv6_%s" % proto)
    corpus.add(ether() / ipv4(options=[IPOption(b"\x01" * 11 + b"\x00")], chksum=0x0001) / tcp(corpus) /
               payload(corpus, 20), "bad_ip_csum_options")
    corpus.add(ether() / ipv6() / hbh(8) / tcp(corpus, chksum=0) / payload(corpus, 20), "bad_l4_csum_ipv6_hbh")
    corpus.add(ether() / ARP(hwsrc=MAC_REMOTE, psrc="192.0.2.10", pdst="192.0.2.1"), "bad_fcs_arp", bad_fcs=True)
    corpus.add(ether() / ipv4() / tcp(corpus) / payload(corpus, 100), "mac_error_tcp", error=1)
    corpus.add(ether((0x8100, 8)) / ipv6() / udp(corpus) / payload(corpus, 3), "mac_error_udp_min", error=1)
    corpus.add(ether() / ipv4() / tcp(corpus) / payload(corpus, 100), "mac_error_bad_fcs", error=1, bad_fcs=True)

    # Length errors
    corpus.add(ether() / ipv4(len=200) / tcp(corpus) / payload(corpus, 60), "ipv4_len_past_frame")
    corpus.add(ether() / ipv6(plen=300) / udp(corpus) / payload(corpus, 60), "ipv6_len_past_frame")
    corpus.add(ether() / ipv4() / udp(corpus) / payload(corpus, 10), "padded_min_udp", pad_byte=0xFF)
    corpus.add(ether() / ipv4() / tcp(corpus) / payload(corpus, 0), "padded_min_tcp_ack")
    corpus.add(ether((0x8100, 2)) / ipv4() / tcp(corpus) / payload(corpus, 1), "padded_min_tcp_vlan")
    corpus.add(ether() / ipv6() / udp(corpus) / payload(corpus, 0), "ipv6_udp_no_pad")
    corpus.add(ether() / ipv4() / tcp(corpus) / payload(corpus, 40), "ipv4_tcp_padding_after_ip", pad_to=140)
    corpus.add(ether() / ipv4() / tcp(corpus), "runt58_tcp", pad_to=0)
    corpus.add(ether() / ipv4() / tcp(corpus) / payload(corpus, 5), "runt63_tcp", pad_to=0)
    corpus.add(ether((0x8100, 6)) / ipv4() / udp(corpus) / payload(corpus, 2), "runt52_udp", pad_to=0)
    corpus.add(ether() / ARP(hwsrc=MAC_REMOTE, psrc="192.0.2.10", pdst="192.0.2.1"), "runt46_arp", pad_to=0)

    # Truncated frames
    cuts = [
        ("l2_only", ether() / ipv4() / tcp(corpus), 14),
        ("ipv4_mid_l3", ether() / ipv4() / tcp(corpus) / payload(corpus, 100), 14 + 10),
        ("ipv4_options_mid_l3", ether() / ipv4(options=[IPOption(b"\x01" * 39 + b"\x00")]) / tcp(corpus) /
         payload(corpus, 100), 14 + 44),
        ("ipv4_mid_tcp", ether() / ipv4() / tcp(corpus) / payload(corpus, 100), 14 + 20 + 10),
        ("ipv4_mid_tcp_options", ether((0x8100, 3), (0x8100, 4)) / ipv4(options=[IPOption(b"\x01" * 39 + b"\x00")])
         / tcp(corpus, opt_mss(1460) + b"\x01" * 34) / payload(corpus, 100), 22 + 60 + 40),
        ("ipv4_mid_udp", ether() / ipv4() / udp(corpus) / payload(corpus, 100), 14 + 20 + 3),
        ("ipv6_mid_l3", ether() / ipv6() / tcp(corpus) / payload(corpus, 100), 14 + 30),
        ("ipv6_mid_ext", ether() / ipv6() / hbh(64) / dst_opt(64) / tcp(corpus) / payload(corpus, 100), 14 + 40 + 100),
        ("ipv6_mid_tcp", ether((0x88A8, 1)) / ipv6() / hbh(16) / tcp(corpus, opt_ts(1, 2) + b"\x01\x01") /
         payload(corpus, 100), 18 + 40 + 16 + 20),
        ("ipv6_mid_udp", ether() / ipv6() / udp(corpus) / payload(corpus, 100), 14 + 40 + 2),
    ]
    for name, packet, cut in cuts:
        corpus.add(packet, "truncated_%s" % name, truncate=cut, pad_to=0)

    # Frame sizes
    sizes = [64, 65, 66, 95, 96, 97, 127, 128, 129, 255, 256, 257, 511, 512, 513, 1023, 1024, 1025, 1514,
             1518, 1522, 2048, 4096, 9000, 9017, 9018]
    sizes += sorted(rnd.randrange(64, 9019) for _ in range(10))
    for index, size in enumerate(sizes):
        tags = tag_sets[index % 3]
        if index % 2:
            header = ether(*tags) / ipv6() / tcp(corpus, opt_ts(index, index * 3) + b"\x01\x01")
        else:
            header = ether(*tags) / ipv4() / udp(corpus)
        fill = size - 4 - len(bytes(header))
        if fill < 0:
            header = ether(*tags) / ipv4() / udp(corpus)
            fill = size - 4 - len(bytes(header))
        corpus.add(header / payload(corpus, fill), "size%d" % size, pad_to=0)

    # Random mix
    option_choices = option_sets(corpus)[:10]
    for index in range(60):
        tags = tag_sets[rnd.randrange(4)]
        if rnd.random() < 0.5:
            l3 = ipv4(id=rnd.randrange(65536))
        else:
            l3 = ipv6()
        if rnd.random() < 0.6:
            l4 = tcp(corpus, rnd.choice(option_choices)[1], flags=rnd.choice(["A", "PA", "FA", "S", "SA"]))
        else:
            l4 = udp(corpus)
        corpus.add(ether(*tags) / l3 / l4 / payload(corpus, rnd.randrange(0, 1500)), "mix%d" % index)

    # Random frames with errors, half of them back to back
    all_options = option_sets(corpus)
    for index in range(200):
        tags = rnd.choice(tag_sets) if rnd.random() < 0.97 else ((0x8100, 1), (0x8100, 2), (0x88A8, 3))
        version = rnd.choice((4, 6))
        if version == 4:
            count = 4 * rnd.randrange(0, 11) if rnd.random() < 0.3 else 0
            options = [IPOption(b"\x01" * (count - 1) + b"\x00")] if count else []
            fields = {"options": options, "id": rnd.randrange(65536)}
            if rnd.random() < 0.1:
                fields.update(flags=rnd.choice(["MF", 0]), frag=rnd.randrange(1, 8192))
            if rnd.random() < 0.03:
                fields["chksum"] = rnd.randrange(65536)
            l3 = ipv4(**fields)
        else:
            l3 = ipv6()
            for position in range(rnd.choice((0, 0, 1, 2, 3))):
                choice = rnd.random()
                if choice < 0.3 and position == 0:
                    l3 = l3 / hbh(8 * rnd.randrange(1, 9))
                elif choice < 0.5:
                    l3 = l3 / IPv6ExtHdrRouting(addresses=["2001:db8:9::7"] * rnd.randrange(0, 4),
                                                segleft=0 if rnd.random() < 0.85 else 1)
                elif choice < 0.95:
                    l3 = l3 / dst_opt(8 * rnd.randrange(1, 9))
                else:
                    l3 = l3 / IPv6ExtHdrFragment(offset=rnd.randrange(8192), m=rnd.randrange(2), id=index)
        kind = rnd.random()
        bad_l4 = rnd.random() < 0.05
        if kind < 0.55:
            fields = {"chksum": rnd.randrange(65536)} if bad_l4 else {}
            l4 = tcp(corpus, rnd.choice(all_options)[1], flags=rnd.choice(["A", "PA", "S", "SA", "FA", "R"]),
                     **fields)
        elif kind < 0.9:
            l4 = udp(corpus, **({"chksum": rnd.randrange(65536)} if bad_l4 else {}))
        else:
            l4 = Raw(b"")
            if version == 4:
                l3.proto = rnd.choice((1, 2, 47, 50))
            else:
                l3.lastlayer().nh = rnd.choice((58, 59, 50))
        size = rnd.randrange(0, 100) if rnd.random() < 0.6 else rnd.randrange(100, 2000)
        packet = ether(*tags) / l3 / l4 / payload(corpus, size)
        options = {"back_to_back": int(rnd.random() < 0.5), "bad_fcs": rnd.random() < 0.05,
                   "error": int(rnd.random() < 0.03)}
        if rnd.random() < 0.05:
            cut = rnd.randrange(20, 120)
            while cut > 14 and not corpus.add(packet, "random%d_cut" % index, truncate=cut, pad_to=0, **options):
                cut -= 1
        else:
            corpus.add(packet, "random%d" % index, **options)

    # Back to back
    for index in range(160):
        kind = index % 8
        if kind in (0, 1, 2, 3):
            packet = ether() / ipv4() / tcp(corpus) / payload(corpus, 6 + (kind & 1))
        elif kind == 4:
            packet = ether() / ipv4() / udp(corpus) / payload(corpus, 18)
        elif kind == 5:
            packet = ether() / ipv4() / udp(corpus) / payload(corpus, 19)
        elif kind == 6:
            packet = ether((0x8100, 12)) / ipv6() / udp(corpus) / payload(corpus, 0)
        else:
            packet = ether() / ipv6() / tcp(corpus) / payload(corpus, rnd.randrange(0, 120))
        corpus.add(packet, "b2b%d" % index, back_to_back=2, pad_to=0)


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else DEFAULT_OUTPUT
    corpus = Corpus()
    build(corpus)
    corpus.write(path)
    print("%d frames written to %s" % (len(corpus.frames), path))


if __name__ == "__main__":
    main()
