#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

from run import apply, read_table

ROOT = Path(__file__).resolve().parents[2]
PROOFS = ROOT / "dv" / "mutants" / "proofs"
TIMEOUT_S = 3600


def sby_text(proof, sources, gate):
    names = [Path(source).name for source in sources] + [gate, f"{proof['miter']}.sv"]
    files = [str(ROOT / source) for source in sources] + [gate, str(PROOFS / f"{proof['miter']}.sv")]
    # Induction needs a depth; the property-directed engine finds its own invariant
    depth = [f"depth {proof['depth']}"] if proof["depth"] != "-" else []
    define = "-DCPS_BUILD_SMALL " if proof["build"] == "small" else ""
    return "\n".join([
        "[options]",
        "mode prove",
        *depth,
        "",
        "[engines]",
        proof["engine"],
        "",
        "[script]",
        f"read_slang {define}{' '.join(names)} --top {proof['miter']}",
        f"prep -top {proof['miter']}",
        "",
        "[files]",
        *files,
        "",
    ])


def eqy_text(proof, sources, gate):
    # Both sides elaborate the same top, the gate side with the mutant copy of the row's file
    strategy = proof["engine"].split()[1]
    define = "-DCPS_BUILD_SMALL " if proof["build"] == "small" else ""
    sides = []
    for side, changed in (("gold", str(ROOT / proof["file"])), ("gate", gate)):
        files = [str(ROOT / source) for source in sources] + [changed, str(PROOFS / f"{proof['miter']}.sv")]
        sides += [f"[{side}]", f"read_slang {define}{' '.join(files)} --top {proof['miter']}",
                  f"prep -top {proof['miter']}", ""]
    return "\n".join([
        *sides,
        # One partition per output group keeps the run to a few solver calls
        "[collect *]",
        "group *",
        "",
        f"[strategy {strategy}]",
        f"use {strategy}",
        f"depth {proof['depth']}",
        "",
    ])


def prove_eqy(row, proof, target):
    copy = target / "copy"
    if not apply(copy, row):
        return "line gone"
    (target / "proof.eqy").write_text(eqy_text(proof, proof["sources"].split(), str(copy / row["file"])))
    with open(target / "proof.log", "w") as handle:
        try:
            status = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=target, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_S).returncode
        except subprocess.TimeoutExpired:
            return "time-out"
    if status != 0 or "Successfully proved designs equivalent" not in (target / "proof.log").read_text():
        return "fail"
    return "pass"


def prove(row, proof, out):
    # The mutant is applied to a copy of its file, renamed so that both copies elaborate side by side
    target = out / f"{row['id']}_{proof['build']}"
    if target.exists():
        shutil.rmtree(target)
    (target / "copy").mkdir(parents=True)
    copy = target / "copy"
    (copy / row["file"]).parent.mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], copy / row["file"])
    if proof["engine"].startswith("eqy"):
        return prove_eqy(row, proof, target)
    if not apply(copy, row):
        return "line gone"
    text = (copy / row["file"]).read_text()
    header = f"module {proof['module']}\n"
    if header not in text:
        return "module not found"
    gate = f"{proof['module']}_mutant.sv"
    (target / gate).write_text(text.replace(header, f"module {proof['module']}_mutant\n", 1))
    (target / "proof.sby").write_text(sby_text(proof, proof["sources"].split(), gate))
    with open(target / "proof.log", "w") as handle:
        try:
            subprocess.run(["sby", "-f", "proof.sby"], cwd=target, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return "time-out"
    status = target / "proof" / "status"
    if not status.is_file():
        return "no status"
    return status.read_text().split()[0].lower()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "proofs")
    parser.add_argument("ids", nargs="*", help="rows to prove; all with a miter by default")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    proofs = read_table(PROOFS / "proofs.tsv")
    if args.ids:
        proofs = [proof for proof in proofs if proof["id"] in args.ids]

    failures = 0
    for proof in proofs:
        proof["file"] = rows[proof["id"]]["file"]
        verdict = prove(rows[proof["id"]], proof, args.out.resolve())
        print(f"{proof['id']:7} {proof['build']:5} {proof['miter']:18} {verdict}", flush=True)
        if verdict != "pass":
            failures += 1
    if failures:
        sys.exit(f"FAILED: {failures} proof(s) not closed")


if __name__ == "__main__":
    main()
