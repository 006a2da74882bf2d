#!/usr/bin/env python3
"""Assignments that read the kept bits of a testbench net out of a flat netlist."""
import re
import sys

if len(sys.argv) != 4:
    sys.exit("usage: gate_nets.py NETLIST NET TARGET")
netlist, net, target = sys.argv[1:]
pattern = re.compile(r"\s*wire\s+\\" + re.escape(net) + r"\[(\d+)\]\s*;")
bits = set()
with open(netlist) as handle:
    for line in handle:
        match = pattern.match(line)
        if match:
            bits.add(int(match.group(1)))
if not bits:
    sys.exit(f"gate_nets: {net} is not in {netlist}")
for bit in sorted(bits):
    print(f"    {target}[{bit}] = u_netlist.\\{net}[{bit}] ;")
