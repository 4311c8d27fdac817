#!/bin/sh
# Decode captured TX frames with tshark
#
# Usage: pcap_check.sh FILE.pcap...
# Fails unless every frame decodes as Ethernet, IPv4 and UDP with no error or
# malformed mark. The transport port is decoded as plain data, because
# tshark otherwise takes port 4791 for RoCE and reports our records as bad.
set -u

if [ $# -eq 0 ]; then
  echo "usage: $0 FILE.pcap..." >&2
  exit 2
fi
if ! command -v tshark >/dev/null 2>&1; then
  echo "pcap_check: tshark is not installed" >&2
  exit 2
fi

status=0
total=0
for file in "$@"; do
  if [ ! -s "$file" ]; then
    echo "pcap_check: $file: missing or empty"
    status=1
    continue
  fi
  fields=$(tshark -r "$file" -o ip.check_checksum:TRUE -d udp.port==4791,data \
    -T fields -E separator=/t -e frame.number -e frame.protocols \
    -e _ws.expert.severity -e _ws.malformed 2>/dev/null)
  if [ $? -ne 0 ]; then
    echo "pcap_check: $file: tshark could not read it"
    status=1
    continue
  fi
  frames=$(printf '%s\n' "$fields" | grep -c .)
  total=$((total + frames))
  bad=$(printf '%s\n' "$fields" | awk -F '\t' '
    NF == 0 || $1 == "" { next }
    {
      worst = 0
      n = split($3, levels, ",")
      for (i = 1; i <= n; i++) if (levels[i] + 0 > worst) worst = levels[i] + 0
      if ($2 !~ /^eth:ethertype:ip:udp(:|$)/ || worst >= 8388608 || $4 != "")
        print "  frame " $1 ": " $2 " severity " worst
    }')
  if [ -n "$bad" ]; then
    echo "pcap_check: $file: frames that do not decode cleanly"
    printf '%s\n' "$bad"
    status=1
  else
    echo "pcap_check: $file: $frames frames decode as Ethernet, IPv4 and UDP"
  fi
done
if [ "$total" -eq 0 ]; then
  echo "pcap_check: no frames captured"
  status=1
fi
exit $status
