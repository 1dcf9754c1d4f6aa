#!/usr/bin/env python3
import re
import sys
from pathlib import Path

out = Path(sys.argv[1])
top = sys.argv[2]
problems = []


def read(name):
    path = out / name
    if not path.is_file():
        problems.append(f"missing report {name}")
        return ""
    return path.read_text()


def family(pin):
    # Register name without bit indices, array slots or the cell tag
    name = re.sub(r"\$_\w+/\w+$", "", pin)
    return re.sub(r"\[\d+\]", "[]", name)


results = read("results.rpt")
fields = {}
for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
    match = re.search(rf"^{key} (\S+)", results, re.M)
    if match:
        fields[key] = match.group(1)
    else:
        problems.append(f"results.rpt has no line '{key}'")

log = read("log")
estimate = re.search(r"\[FLOW-040\].*?(missed by [\d.]+ ps|met[^,;]*)", log)
if not estimate:
    problems.append("the log has no layout estimate (FLOW-040)")

macros = []
for line in read("cells.rpt").splitlines():
    match = re.match(r"\s*(\d+)\s+([\d.]+)\s+(fake\w+)", line)
    if match:
        macros.append((match.group(3), int(match.group(1)), float(match.group(2))))
if f"=== {top} ===" not in read("cells.rpt"):
    problems.append(f"cells.rpt has no table for {top}")

endpoints = []
for line in read("endpoints.rpt").splitlines():
    match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
    if match:
        endpoints.append((float(match.group(2)), match.group(3), match.group(1)))
    elif line.startswith("Endpoint"):
        problems.append(f"unparsed endpoint line: {line}")
if not endpoints:
    problems.append("endpoints.rpt lists no endpoint")

print(f"Synthesis of {out}")
for key, value in fields.items():
    print(f"  {key:22} {value}")
if estimate:
    print(f"  {'layout estimate':22} {estimate.group(1)}")
print("  macros:")
for name, count, area in macros:
    print(f"    {count:4} x {name} ({area:.1f} um2)")
failing = [e for e in endpoints if e[0] < 0]
print(f"  failing endpoints among the {len(endpoints)} worst listed: {len(failing)}")
print("  worst 10 endpoints:")
for slack, start, end in endpoints[:10]:
    print(f"    {slack:8.1f}  {start}  ->  {end}")
print("  worst path of each of the 10 worst register groups:")
seen = set()
for slack, start, end in endpoints:
    key = (family(start), family(end))
    if key in seen:
        continue
    seen.add(key)
    print(f"    {slack:8.1f}  {key[0]}  ->  {key[1]}")
    if len(seen) == 10:
        break
for name in ("inputs.rpt", "outputs.rpt"):
    lines = [l for l in read(name).splitlines() if l.startswith("Endpoint")]
    if lines:
        print(f"  worst from {name[:-4]}: {lines[0]}")
    else:
        problems.append(f"{name} lists no path")

print("  worst path from and to each unit's registers:")
for unit in sys.argv[3:]:
    for side in ("from", "to"):
        lines = [l for l in read(f"{side}_{unit}.rpt").splitlines() if l.startswith("Endpoint")]
        if lines:
            match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", lines[0])
            print(f"    {side:4} {unit:6} {float(match.group(2)):8.1f}  {match.group(3)}  ->  {match.group(1)}")
        else:
            problems.append(f"{side}_{unit}.rpt lists no path")

for problem in problems:
    print(f"ERROR: {problem}")
if problems:
    sys.exit(2)
if "worst slack" in fields and float(fields["worst slack"]) < 0:
    print("SETUP TIMING MISSED at the slow corner")
    sys.exit(1)
