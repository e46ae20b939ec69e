#!/usr/bin/env python3
# ============================================================================
# gen_frames.py : market-data tick and order frame templates
# ============================================================================
"""Writes frames.txt, one frame template a line.

Each line holds the template name, its role (tick, order or other), the byte
offset of the 4-byte message number that the testbench fills in, the frame
length with FCS, and the frame bytes in hex with the FCS of the template.
"""

import struct
import sys
import zlib
from pathlib import Path

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_Router_Alert, IPOption_RR
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

FEED_PORT_FIRST = 30001  # tick group 1, first-match
FEED_PORT_ALL = 30002    # tick group 2, all-match
ORDER_PORT_FIRST = 9001
ORDER_PORT_ALL = 9002

VENUE_MAC = "02:00:00:00:10:01"
CLIENT_MAC = "02:00:00:00:20:02"
GATEWAY_MAC = "02:00:00:00:30:03"


def tick_payload(length):
    # message type, message length, message number, symbol, price, quantity
    body = struct.pack(">HHI", 0x0101, length, 0) + b"GRSB" + struct.pack(">IH", 0, 0)
    return body + bytes(max(0, length - len(body)))


def order_payload(length):
    # order type, flags, referenced message number, client order id
    body = struct.pack(">BBI", 0x44, 0x01, 0)
    return body + bytes(max(0, length - len(body)))


def l2(src, dst, tags):
    eth = Ether(src=src, dst=dst)
    if tags == 1:
        eth = eth / Dot1Q(vlan=101)
    elif tags == 2:
        eth = eth / Dot1AD(vlan=201) / Dot1Q(vlan=102)
    return eth


def ip_layer(version):
    if version == 4:
        return IP(src="10.1.0.1", dst="239.1.1.1", ttl=8)
    return IPv6(src="fd00::1", dst="ff15::1:1", hlim=8)


def fill(pkt, length):
    raw = bytes(pkt)
    pad = length - 4 - len(raw)
    if pad < 0:
        raise ValueError("template longer than its length")
    return raw + bytes(pad)


def tick(name, version, tags, dport, length):
    head = l2(VENUE_MAC, "01:00:5e:01:01:01", tags) / ip_layer(version) / UDP(sport=40000, dport=dport)
    payload_len = length - 4 - len(bytes(head))
    pkt = head / Raw(tick_payload(payload_len))
    return name, "tick", len(bytes(head)) + 4, fill(pkt, length)


# IPv4 with options and no UDP or TCP header. The parser's payload then
# starts at the ICMP header, and the message number is placed in the echo
# identifier and sequence (payload bytes 4 to 7), where the UDP tick profile
# reads it.
def icmp_tick(name, tags, options, length):
    ip = IP(src="10.1.0.1", dst="239.1.1.2", ttl=8, options=options)
    head = l2(VENUE_MAC, "01:00:5e:01:01:02", tags) / ip
    echo = ICMP(type=8, id=0, seq=0)
    payload_len = length - 4 - len(bytes(head / echo))
    pkt = head / echo / Raw(tick_payload(payload_len))
    return name, "tick", len(bytes(head)) + 4, fill(pkt, length)


def order(name, version, tags, dport, length, options=b""):
    tcp = TCP(sport=50000, dport=dport, flags="PA", seq=1000, ack=2000, options=[])
    if options:
        tcp = TCP(sport=50000, dport=dport, flags="PA", seq=1000, ack=2000,
                  options=[("NOP", None), ("NOP", None), ("Timestamp", (1, 2))])
    ip = IP(src="10.2.0.2", dst="10.3.0.3", ttl=64) if version == 4 else \
        IPv6(src="fd00::2", dst="fd00::3", hlim=64)
    head = l2(CLIENT_MAC, GATEWAY_MAC, tags) / ip / tcp
    payload_len = length - 4 - len(bytes(head))
    pkt = head / Raw(order_payload(payload_len))
    return name, "order", len(bytes(head)) + 2, fill(pkt, length)


def other(name, pkt, length):
    return name, "other", 0, fill(pkt, length)


def templates():
    yield tick("tick_v4", 4, 0, FEED_PORT_FIRST, 64)
    yield tick("tick_v4_vlan", 4, 1, FEED_PORT_FIRST, 96)
    yield tick("tick_v4_qinq", 4, 2, FEED_PORT_FIRST, 128)
    yield tick("tick_v6", 6, 0, FEED_PORT_FIRST, 110)
    yield tick("tick_v4_long", 4, 0, FEED_PORT_FIRST, 1500)
    yield tick("tick_v6_long", 6, 1, FEED_PORT_FIRST, 1024)
    yield tick("tick_all_v4", 4, 0, FEED_PORT_ALL, 64)
    yield tick("tick_all_v6", 6, 0, FEED_PORT_ALL, 100)
    yield icmp_tick("tick_icmp_opts", 0, [IPOption_Router_Alert()], 72)
    yield icmp_tick("tick_icmp_opts_vlan", 1, [IPOption_RR(routers=["10.1.0.254", "10.1.0.253"])], 96)
    yield icmp_tick("tick_icmp_opts_qinq", 2,
                    [IPOption_RR(routers=[f"10.1.0.{i}" for i in range(1, 9)])], 128)
    yield order("order_v4", 4, 0, ORDER_PORT_FIRST, 64)
    yield order("order_v4_vlan", 4, 1, ORDER_PORT_FIRST, 90)
    yield order("order_v4_opts", 4, 0, ORDER_PORT_FIRST, 100, options=b"ts")
    yield order("order_v6", 6, 2, ORDER_PORT_FIRST, 120)
    yield order("order_v4_long", 4, 0, ORDER_PORT_FIRST, 600)
    yield order("order_all_v4", 4, 0, ORDER_PORT_ALL, 64)
    yield order("order_all_v6", 6, 0, ORDER_PORT_ALL, 100)
    yield other("other_arp", Ether(src=CLIENT_MAC, dst="ff:ff:ff:ff:ff:ff") / ARP(pdst="10.2.0.9"), 64)
    yield other("other_udp", Ether(src=VENUE_MAC, dst=GATEWAY_MAC) / IP(src="10.1.0.1", dst="10.9.9.9")
                / UDP(sport=1234, dport=5353) / Raw(b"q" * 40), 96)


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).with_name("frames.txt")
    lines = ["# generated by dv/tests/cases/gen_frames.py with scapy, do not edit"]
    for name, role, number_offset, body in templates():
        frame = body + struct.pack("<I", zlib.crc32(body) & 0xFFFFFFFF)
        lines.append(f"{name} {role} {number_offset} {len(frame)} {frame.hex()}")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
