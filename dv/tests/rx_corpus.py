#!/usr/bin/env python3
# Malformed-frame corpus of the receive checks
#
# This script generated dv/tests/cases/rx_corpus.txt with scapy. Run it again with
# `make corpus` after a change, and commit the script and the corpus together.
#
# The frames are addressed to engine 0 of the two-engine top-level bench (node id 0, MAC
# 02:4D:52:00:00:01, IPv4 10.77.0.1, UDP port 4791). Most come from node 7, a peer that the
# test brings UP at engine 0 and that no engine plays, so the bench knows its whole session.
# Each malformed frame stands between two valid control frames: an ACK from node 7 that
# changes nothing, or a PUT REQ from node 7 into its own 4 KB slot of a scratch buffer. Some
# control frames give odd values to the fields that the receive checks leave alone (Ethernet
# and IPv4 source, DSCP, identification, flags, TTL, UDP source port and checksum).
#
# File format, one block a frame:
#
#   frame NAME COUNTER FLAGS LENGTH
#   LENGTH bytes in hex, 16 to a line
#
# COUNTER is the index of the counter that the frame must move by one: a drop counter, or
# RX_FRAMES (21) for a valid frame. FLAGS is "-" or letters that the bench applies as it
# injects the frame:
#
#   f  assert the bad-FCS flag (tuser) on the last beat
#   e  write node 7's session epoch into byte 46
#   x  write node 7's session epoch plus one into byte 46
#   p  write the next REQ PSN of node 7's session into bytes 48 to 50
#   a  add the open PSN to the ACK PSN in bytes 51 to 53
#
# The patched bytes lie outside the IPv4 header, so its checksum stays as written here.
# Valid frames carry an ACK PSN offset of 0, which names the open PSN, the sent PSN of a
# destination that was never sent to. Malformed frames carry an offset of 256, so their ACK
# PSN would be counted in RX_BAD_ACK if it were ever processed. PUT records of malformed frames
# point into a reject buffer that nothing else writes. Every record carries the bench's remote
# key of the window over its RADDR (windows 12 to 14, tag 1, one per 2^32 bytes from
# 0x43_0000_0000), so a valid REQ passes the responder's key check.
import sys

from scapy.all import IP, UDP, Ether, Packet, Raw, bind_layers
from scapy.fields import BitField, ByteField, LongField, ShortField, X3BytesField

# Bench configuration
NODE = 0
PHANTOM = 7
DOWN_SOURCE = 9
PORT = 4791
SCRATCH_BASE = 0x0000_0044_0000_0000
REJECT_BASE = 0x0000_0045_0000_0000
REJECT_STRIDE = 0x2000
REMOTE_BASE = 0x0000_0043_0000_0000
REMOTE_FIRST_WINDOW = 12
REMOTE_LEAD = 0x1000
REMOTE_TAG = 0x001
ACK_OFFSET_BAD = 256

# Counter indexes
RX_BAD_FCS = 0
RX_BAD_ETH = 1
RX_BAD_IP = 2
RX_BAD_IP_CSUM = 3
RX_BAD_UDP = 4
RX_BAD_TRANSPORT = 5
RX_BAD_SOURCE = 6
RX_BAD_EPOCH = 7
RX_BAD_RECORDS = 8
RX_BAD_LENGTH = 9
RX_PEER_DOWN = 20
RX_FRAMES = 21

OP_PUT, OP_GET, OP_FADD, OP_CAS = 1, 2, 3, 4
FT_REQ, FT_RESP, FT_ACK = 1, 2, 3


def node_mac(node):
    value = 0x02_4D_52_00_00_00 | (node + 1) | (node << 12)
    return ":".join(f"{(value >> (40 - 8 * i)) & 0xFF:02x}" for i in range(6))


def node_ip(node):
    return f"10.77.0.{node + 1}"


class Transport(Packet):
    name = "MR transport"
    fields_desc = [
        BitField("version", 1, 4),
        BitField("type", FT_ACK, 4),
        ByteField("flags", 0),
        ByteField("source", PHANTOM),
        ByteField("destination", NODE),
        ByteField("epoch", 0),
        ByteField("nak_code", 0),
        X3BytesField("psn", 0),
        X3BytesField("ack_psn", 0),
        LongField("sack", 0),
        ByteField("record_count", 0),
        ByteField("nak_index", 0),
    ]


class Record(Packet):
    name = "MR record"
    fields_desc = [
        BitField("opcode", OP_PUT, 4),
        BitField("length_minus_one", 0, 12),
        ShortField("rkey", 0),
        ShortField("slot", 0),
        ShortField("sequence", 0),
        LongField("raddr", 0),
    ]


bind_layers(UDP, Transport, dport=PORT)


def pattern(seed, length):
    return bytes((seed * 131 + i * 29 + 7) & 0xFF for i in range(length))


def remote_key(raddr):
    return (REMOTE_TAG << 4) | (REMOTE_FIRST_WINDOW + ((raddr + REMOTE_LEAD - REMOTE_BASE) >> 32))


def record(opcode, length, raddr, data=None, data_bytes=None):
    """A record header and its data, padded with zeros to 16 bytes"""
    if data is None:
        data = b""
        if opcode == OP_PUT:
            data = pattern(raddr >> 6, length)
        elif opcode in (OP_FADD, OP_CAS):
            data = pattern(raddr >> 3, 16)
    if data_bytes is None:
        data_bytes = (len(data) + 15) // 16 * 16
    body = data.ljust(data_bytes, b"\0")[:data_bytes]
    header = Record(opcode=opcode, length_minus_one=length - 1, rkey=remote_key(raddr), raddr=raddr)
    return bytes(header) + body


def build(records=b"", eth=None, ip=None, udp=None, **transport):
    """A frame from node 7 to engine 0, with any header field overridden"""
    eth_fields = dict(dst=node_mac(NODE), src=node_mac(PHANTOM), type=0x0800)
    ip_fields = dict(version=4, ihl=5, tos=0, id=0, flags="DF", ttl=64, proto=17,
                     src=node_ip(PHANTOM), dst=node_ip(NODE))
    udp_fields = dict(sport=PORT, dport=PORT, chksum=0)
    eth_fields.update(eth or {})
    ip_fields.update(ip or {})
    udp_fields.update(udp or {})
    head = Transport(**transport)
    packet = Ether(**eth_fields) / IP(**ip_fields) / UDP(**udp_fields) / head / Raw(records)
    return bytes(packet)


class Corpus:
    def __init__(self):
        self.frames = []
        self.valid_reqs = 0
        self.rejects = 0

    def add(self, name, counter, flags, data):
        self.frames.append((name, counter, flags or "-", data))

    # Valid control frames: an ACK that changes nothing, or a PUT into a scratch slot
    def control(self, kind="ack"):
        # Fields outside the receive checks take odd values in some frames, which must still pass
        odd = {}
        if kind.endswith("_unchecked"):
            odd = dict(eth=dict(src="02:00:00:00:00:99"),
                       ip=dict(tos=0xB8, id=0x1234, flags=0, ttl=1, src="10.77.9.9"),
                       udp=dict(sport=49152, chksum=0xBEEF))
        if kind.startswith("ack"):
            self.add(f"valid_{kind}", RX_FRAMES, "ea", build(type=FT_ACK, **odd))
            return
        slot = SCRATCH_BASE + 0x1000 * self.valid_reqs
        if kind == "largest":
            # 64 records of 64 bytes: 5,184 bytes, the longest valid frame
            records = b"".join(record(OP_PUT, 64, slot + 64 * r) for r in range(64))
            count = 64
        else:
            length = 1 + (self.valid_reqs * 37) % 200
            records = record(OP_PUT, length, slot + 8 * (self.valid_reqs % 5))
            count = 1
        self.add(f"valid_{kind}", RX_FRAMES, "epa",
                 build(records, type=FT_REQ, record_count=count, **odd))
        self.valid_reqs += 1

    def reject_base(self):
        base = REJECT_BASE + REJECT_STRIDE * self.rejects
        self.rejects += 1
        return base

    # One malformed frame, whose PUT records land in a reject slot of their own
    def bad(self, name, counter, flags, maker):
        data = maker(self.reject_base())
        self.add(name, counter, flags, data)


def bad_put(raddr, length=32, **fields):
    fields.setdefault("type", FT_REQ)
    fields.setdefault("record_count", 1)
    fields.setdefault("ack_psn", ACK_OFFSET_BAD)
    return build(record(OP_PUT, length, raddr), **fields)


def bad_ack(**fields):
    fields.setdefault("type", FT_ACK)
    fields.setdefault("ack_psn", ACK_OFFSET_BAD)
    return build(**fields)


def set_ip_checksum(frame, value):
    return frame[:24] + value.to_bytes(2, "big") + frame[26:]


def cases():
    """Malformed frames in the order of the receive checks"""
    # Bad FCS
    yield "bad_fcs_put", RX_BAD_FCS, "fepa", lambda a: bad_put(a)
    yield "bad_fcs_short", RX_BAD_FCS, "f", lambda a: bad_ack()[:40]

    # Length
    yield "short_63", RX_BAD_LENGTH, "ea", lambda a: bad_ack()[:63]
    yield "short_42", RX_BAD_LENGTH, "-", lambda a: bad_ack()[:42]
    yield "short_wrong_mac", RX_BAD_LENGTH, "-", \
        lambda a: bad_ack(eth=dict(dst=node_mac(1)))[:60]
    yield "long_5200", RX_BAD_LENGTH, "epa", lambda a: build(
        b"".join(record(OP_PUT, 1696, a + 0x800 * r) for r in range(3)),
        type=FT_REQ, record_count=3, ack_psn=ACK_OFFSET_BAD)
    yield "long_5185", RX_BAD_LENGTH, "epa", lambda a: build(
        b"".join(record(OP_PUT, 64, a + 64 * r) for r in range(64)) + b"\0",
        type=FT_REQ, record_count=64, ack_psn=ACK_OFFSET_BAD)

    # Ethernet
    yield "wrong_dst_mac", RX_BAD_ETH, "epa", \
        lambda a: bad_put(a, eth=dict(dst=node_mac(1)))
    yield "broadcast_dst_mac", RX_BAD_ETH, "ea", \
        lambda a: bad_ack(eth=dict(dst="ff:ff:ff:ff:ff:ff"))
    yield "wrong_ethertype", RX_BAD_ETH, "epa", lambda a: bad_put(a, eth=dict(type=0x86DD))
    yield "wrong_mac_and_ip_version", RX_BAD_ETH, "ea", \
        lambda a: bad_ack(eth=dict(dst=node_mac(5)), ip=dict(version=6))

    # IPv4
    yield "ip_version_6", RX_BAD_IP, "epa", lambda a: bad_put(a, ip=dict(version=6))
    yield "ip_header_length_6", RX_BAD_IP, "ea", lambda a: bad_ack(ip=dict(ihl=6))
    yield "ip_protocol_tcp", RX_BAD_IP, "epa", lambda a: bad_put(a, ip=dict(proto=6))
    yield "ip_wrong_destination", RX_BAD_IP, "epa", \
        lambda a: bad_put(a, ip=dict(dst=node_ip(1)))
    yield "ip_total_length_long", RX_BAD_IP, "epa", lambda a: bad_put(a, ip=dict(len=50 + 48 + 1))
    yield "ip_total_length_short", RX_BAD_IP, "ea", lambda a: bad_ack(ip=dict(len=49))
    yield "ip_version_and_checksum", RX_BAD_IP, "ea", \
        lambda a: set_ip_checksum(bad_ack(ip=dict(version=5)), 0x1234)

    # IPv4 header checksum
    yield "ip_checksum_flipped", RX_BAD_IP_CSUM, "epa", \
        lambda a: (lambda f: set_ip_checksum(f, int.from_bytes(f[24:26], "big") ^ 0x0100))(
            bad_put(a))
    yield "ip_checksum_zero", RX_BAD_IP_CSUM, "ea", lambda a: set_ip_checksum(bad_ack(), 0)

    # UDP
    yield "udp_wrong_port", RX_BAD_UDP, "epa", lambda a: bad_put(a, udp=dict(dport=4792))
    yield "udp_length_long", RX_BAD_UDP, "epa", lambda a: bad_put(a, udp=dict(len=30 + 48 + 16))
    yield "udp_length_short", RX_BAD_UDP, "ea", lambda a: bad_ack(udp=dict(len=29))
    yield "udp_port_and_version", RX_BAD_UDP, "ea", \
        lambda a: bad_ack(udp=dict(dport=17), version=2)

    # Transport header
    yield "transport_version_0", RX_BAD_TRANSPORT, "epa", lambda a: bad_put(a, version=0)
    yield "transport_version_2", RX_BAD_TRANSPORT, "ea", lambda a: bad_ack(version=2)
    yield "frame_type_0", RX_BAD_TRANSPORT, "ea", lambda a: bad_ack(type=0)
    yield "frame_type_4", RX_BAD_TRANSPORT, "epa", lambda a: bad_put(a, type=4)
    yield "frame_type_15", RX_BAD_TRANSPORT, "ea", lambda a: bad_ack(type=15)
    yield "wrong_destination_node", RX_BAD_TRANSPORT, "epa", lambda a: bad_put(a, destination=5)
    yield "nak_code_2_in_ack", RX_BAD_TRANSPORT, "ea", lambda a: bad_ack(nak_code=2)
    yield "nak_code_1_in_req", RX_BAD_TRANSPORT, "epa", lambda a: bad_put(a, nak_code=1)

    # Source node
    yield "source_32", RX_BAD_SOURCE, "epa", lambda a: bad_put(a, source=32)
    yield "source_255", RX_BAD_SOURCE, "ea", lambda a: bad_ack(source=255)
    yield "source_disabled", RX_PEER_DOWN, "epa", lambda a: bad_put(a, source=DOWN_SOURCE)
    yield "source_disabled_ack", RX_PEER_DOWN, "ea", lambda a: bad_ack(source=DOWN_SOURCE)
    yield "source_disabled_bad_records", RX_PEER_DOWN, "epa", \
        lambda a: bad_put(a, source=DOWN_SOURCE, record_count=2)

    # Session epoch
    yield "wrong_epoch_put", RX_BAD_EPOCH, "xpa", lambda a: bad_put(a)
    yield "wrong_epoch_ack", RX_BAD_EPOCH, "xa", lambda a: bad_ack()
    yield "wrong_epoch_bad_records", RX_BAD_EPOCH, "xpa", lambda a: bad_put(a, record_count=3)

    # Records
    yield "count_claims_more_records", RX_BAD_RECORDS, "epa", lambda a: bad_put(a, record_count=2)
    yield "length_claims_more_bytes", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 64, a, data_bytes=32), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)
    yield "header_cut_short", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 16, a)[:8], type=FT_REQ, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "count_claims_fewer_records", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 32, a) + record(OP_PUT, 32, a + 64), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)
    yield "length_claims_fewer_bytes", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 16, a, data_bytes=32), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)
    yield "zero_record_count_req", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 16, a), type=FT_REQ, record_count=0, ack_psn=ACK_OFFSET_BAD)
    yield "count_65", RX_BAD_RECORDS, "epa", lambda a: build(
        b"".join(record(OP_PUT, 1, a + 64 * r) for r in range(65)), type=FT_REQ,
        record_count=65, ack_psn=ACK_OFFSET_BAD)
    yield "opcode_nop_in_req", RX_BAD_RECORDS, "epa", lambda a: build(
        record(0, 16, a, data=b"", data_bytes=0), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)
    yield "opcode_5_in_req", RX_BAD_RECORDS, "epa", lambda a: build(
        record(5, 16, a, data=b"", data_bytes=0), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)
    yield "opcode_15_after_put", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 16, a) + record(15, 16, a + 64, data=b"", data_bytes=0), type=FT_REQ,
        record_count=2, ack_psn=ACK_OFFSET_BAD)
    yield "put_in_resp", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_PUT, 32, a), type=FT_RESP, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "ack_with_get_record", RX_BAD_RECORDS, "ea", lambda a: build(
        record(OP_GET, 32, a), type=FT_ACK, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "ack_with_put_record", RX_BAD_RECORDS, "ea", lambda a: build(
        record(OP_PUT, 16, a), type=FT_ACK, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "ack_with_trailing_bytes", RX_BAD_RECORDS, "ea", lambda a: build(
        bytes(16), type=FT_ACK, record_count=0, ack_psn=ACK_OFFSET_BAD)
    yield "fadd_length_16", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_FADD, 16, a), type=FT_REQ, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "cas_length_4", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_CAS, 4, a), type=FT_REQ, record_count=1, ack_psn=ACK_OFFSET_BAD)
    yield "fadd_length_8_data_short", RX_BAD_RECORDS, "epa", lambda a: build(
        record(OP_FADD, 8, a, data_bytes=0), type=FT_REQ, record_count=1,
        ack_psn=ACK_OFFSET_BAD)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases/rx_corpus.txt"
    corpus = Corpus()
    kinds = ["ack", "put", "ack", "put", "ack_unchecked", "put", "ack", "put", "put_unchecked"]
    corpus.control("put")
    for index, (name, counter, flags, maker) in enumerate(cases()):
        corpus.bad(name, counter, flags, maker)
        corpus.control(kinds[index % len(kinds)])
        print(f"corpus: {name} (counter {counter})")
    corpus.control("largest")

    with open(out, "w") as f:
        f.write("# Receive-check corpus generated by dv/tests/rx_corpus.py (make corpus), not edited by hand\n")
        f.write(f"# {len(corpus.frames)} frames, {corpus.valid_reqs} valid REQ frames\n")
        for name, counter, flags, data in corpus.frames:
            f.write(f"frame {name} {counter} {flags} {len(data)}\n")
            for start in range(0, len(data), 16):
                f.write(" ".join(f"{b:02x}" for b in data[start:start + 16]) + "\n")
    print(f"corpus: {len(corpus.frames)} frames written to {out}")


if __name__ == "__main__":
    main()
