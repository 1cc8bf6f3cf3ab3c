#!/usr/bin/env bash
# Checks an egress capture: every FCS through zlib, IPv4 header and TCP checksums and retransmissions through tshark.
# Usage: scripts/pcap_check.sh [-r ALLOWED_RETRANSMISSIONS] FILE
set -u
allowed=0
while getopts "r:" option; do
  case "$option" in
    r) allowed=$OPTARG ;;
    *) echo "FAIL pcap_check: usage: $0 [-r allowed_retransmissions] file"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
file=${1:-}

fail() {
  echo "FAIL pcap_check ${file:-(none)}: $*"
  exit 1
}

[ -n "$file" ] || fail "no capture file given"
[[ "$allowed" =~ ^[0-9]+$ ]] || fail "retransmission allowance '$allowed' is not a number"
command -v tshark >/dev/null || fail "tshark is not installed"
command -v python3 >/dev/null || fail "python3 is not installed"
[ -e "$file" ] || fail "file missing"
[ -s "$file" ] || fail "file empty"

# FCS of every record
records=$(python3 - "$file" <<'PY'
import struct
import sys
import zlib


def stop(reason):
    print(reason)
    sys.exit(1)


data = open(sys.argv[1], "rb").read()
if len(data) < 24:
    stop("shorter than a pcap header")
magic = data[:4]
if magic in (b"\xd4\xc3\xb2\xa1", b"\x4d\x3c\xb2\xa1"):
    order = "<"
elif magic in (b"\xa1\xb2\xc3\xd4", b"\xa1\xb2\x3c\x4d"):
    order = ">"
else:
    stop("not a classic pcap file")
link = struct.unpack(order + "I", data[20:24])[0]
if link & 0xFFFF != 1:
    stop(f"link type {link & 0xFFFF} is not Ethernet")
if not link & 0x04000000 or link >> 28 != 2:
    stop("header does not mark a 4-byte FCS in every record")
offset = 24
count = 0
while offset < len(data):
    if offset + 16 > len(data):
        stop(f"record {count + 1} header cut short")
    _, _, captured, original = struct.unpack(order + "IIII", data[offset:offset + 16])
    frame = data[offset + 16:offset + 16 + captured]
    count += 1
    if len(frame) != captured or captured != original:
        stop(f"frame {count} cut short")
    if captured < 64:
        stop(f"frame {count} has {captured} bytes, fewer than 64")
    if zlib.crc32(frame[:-4]) != int.from_bytes(frame[-4:], "little"):
        stop(f"frame {count} has a bad FCS")
    offset += 16 + captured
if count == 0:
    stop("no frames")
print(count)
PY
) || fail "${records:-zlib check did not run}"

# Checksums and retransmissions
fields=$(tshark -r "$file" -n -o eth.check_fcs:TRUE -o ip.check_checksum:TRUE -o tcp.check_checksum:TRUE \
  -o tcp.analyze_sequence_numbers:TRUE -T fields -E separator='|' -E occurrence=f \
  -e frame.number -e eth.fcs.status -e ip.checksum.status -e tcp.checksum.status \
  -e tcp.analysis.retransmission -e tcp.analysis.fast_retransmission \
  -e tcp.analysis.spurious_retransmission 2>/dev/null) || fail "tshark could not read the file"

verdict=$(awk -F'|' -v records="$records" -v allowed="$allowed" '
  NF != 7 || $1 !~ /^[0-9]+$/ { print "tshark line " NR " not understood: " $0; bad = 1; exit }
  $2 != "1" { print "frame " $1 " FCS status " ($2 == "" ? "unverified" : $2) " from tshark"; bad = 1; exit }
  $3 != "" && $3 != "1" { print "frame " $1 " has a bad or unverified IPv4 header checksum"; bad = 1; exit }
  $4 != "" && $4 != "1" { print "frame " $1 " has a bad or unverified TCP checksum"; bad = 1; exit }
  $5 != "" || $6 != "" || $7 != "" { retransmissions++ }
  END {
    if (bad) exit 1
    if (NR != records) { print "tshark read " NR " frames of " records; exit 1 }
    if (retransmissions + 0 > allowed + 0) {
      print retransmissions " retransmissions reported, " allowed " expected"
      exit 1
    }
    print NR " frames, " retransmissions + 0 " retransmissions"
  }' <<<"$fields") || fail "$verdict"

echo "PASS pcap_check $file: $verdict"
