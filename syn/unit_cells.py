#!/usr/bin/env python3
import argparse
import gzip
import re
import sys
from collections import Counter, deque
from pathlib import Path

parser = argparse.ArgumentParser(
    description="Cells and registers of each unit in a flat netlist of cps_top")
parser.add_argument("--netlist", required=True)
parser.add_argument("--liberty", nargs="+", required=True)
parser.add_argument("--units", nargs="+", required=True, help="instance names in cps_top, such as u_rx")
args = parser.parse_args()


# LIBRARY PINS
def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


outputs = {}
kinds = {}  # flip-flop, latch, clock gate or macro
for liberty in args.liberty:
    cell = None
    pin = None
    with open_text(liberty) as handle:
        for line in handle:
            match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                outputs.setdefault(cell, set())
                pin = None
                continue
            match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w\[\]]+)\"?\s*\)", line)
            if match:
                pin = match.group(2)
                continue
            match = re.match(r"\s*(ff|latch|clock_gating_integrated_cell|memory)\b", line)
            if match and cell:
                kinds[cell] = {"ff": "flip-flop", "latch": "latch", "memory": "macro"}.get(match.group(1), "clock gate")
            if re.match(r"\s*direction\s*:\s*\"?output", line) and cell and pin:
                outputs[cell].add(pin)
if not outputs:
    sys.exit("no cell read from the Liberty files")

# NETLIST
# One instance a statement: TYPE NAME ( .PIN(net or {nets}), ... );
text = Path(args.netlist).read_text()
body = text[text.index("module cps_top"):]
instance = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.M | re.S)
connection = re.compile(r"\.(\w+)\s*\(\s*(\{[^}]*\}|[^)]*?)\s*\)", re.S)
net_name = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\s*\[\d+\])?")

cells = {}
drivers = {}
for match in instance.finditer(body):
    kind, name, pins = match.groups()
    if kind in ("module", "wire", "input", "output", "assign", "inout"):
        continue
    if kind not in outputs:
        sys.exit(f"cell {kind} of {name} is in no Liberty file")
    name = name.lstrip("\\")
    ins = []
    for pin, nets in connection.findall(pins):
        found = [n.replace(" ", "") for n in net_name.findall(nets)]
        if pin in outputs[kind]:
            for net in found:
                drivers[net] = name
        else:
            ins.extend(found)
    cells[name] = (kind, ins)


# UNITS BY NAME
def unit_of(name):
    for unit in args.units:
        if re.match(rf"(g_\w+\[\d+\]\.)?{unit}\.", name):
            return unit
    return "top"


is_sequential = {name: kind in kinds for name, (kind, _) in cells.items()}
label = {}
queue = deque()
for name in cells:
    if is_sequential[name]:
        label[name] = unit_of(name)
        queue.append(name)

# Gates that drive an output port of the top count with the top's glue
ports = set()
for declaration in re.finditer(r"^\s*output\s+(?:\[[^\]]*\]\s*)?([^;]+);", body, re.M):
    ports.update(port.strip() for port in declaration.group(1).split(","))
for net, driver in drivers.items():
    if re.sub(r"\[\d+\]$", "", net) in ports and driver not in label:
        label[driver] = "top"
        queue.append(driver)
for assign in re.finditer(r"^\s*assign\s+(\S+)\s*=\s*(\S+?)\s*;", body, re.M):
    source = assign.group(2)
    if source in drivers and drivers[source] not in label:
        label[drivers[source]] = "top"
        queue.append(drivers[source])

# A gate counts with the unit of the nearest register or macro that it feeds.
while queue:
    name = queue.popleft()
    for net in cells[name][1]:
        driver = drivers.get(net)
        if driver is not None and driver not in label and not is_sequential[driver]:
            label[driver] = label[name]
            queue.append(driver)

# COUNTS
kinds_shown = ("flip-flop", "macro", "latch", "clock gate")
counts = {kind: Counter() for kind in ("cell",) + kinds_shown}
for name, (kind, _) in cells.items():
    unit = label.get(name, "unattributed")
    counts["cell"][unit] += 1
    if kind in kinds:
        counts[kinds[kind]][unit] += 1
for counter in counts.values():
    counter["total"] = sum(counter.values())

print(f"{'unit':14} {'cells':>9} {'registers':>10} {'macros':>7} {'latches':>8} {'clock gates':>12}")
for unit in args.units + ["top", "unattributed", "total"]:
    print(f"{unit:14} {counts['cell'][unit]:9} {counts['flip-flop'][unit]:10} {counts['macro'][unit]:7} "
          f"{counts['latch'][unit]:8} {counts['clock gate'][unit]:12}")
