#!/usr/bin/env python3
"""Prove a surviving mutant equivalent: apply its row to a copy and run eqy on eqy/ID.eqy."""
import argparse
import os
import shutil
import subprocess
import sys

import run

parser = argparse.ArgumentParser()
parser.add_argument("ids", nargs="+")
parser.add_argument("--build", default=os.path.join(run.ROOT, "build/mutants/proofs"))
args = parser.parse_args()

if not shutil.which("eqy"):
    sys.exit("eqy is not installed")
rows = {row["id"]: row for row in run.read_rows(os.path.join(run.HERE, "mutants.tsv"))}
failed = 0
for ident in args.ids:
    config = os.path.join(run.HERE, "eqy", ident + ".eqy")
    folder = os.path.abspath(os.path.join(args.build, ident))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, os.path.dirname(rows[ident]["file"])))
    shutil.copy(os.path.join(run.ROOT, rows[ident]["file"]), os.path.join(folder, rows[ident]["file"]))
    note = run.apply(folder, rows[ident])
    if note:
        print("%s: %s" % (ident, note))
        failed += 1
        continue
    with open(config) as handle:
        text = handle.read().format(gold=os.path.join(run.ROOT, rows[ident]["file"]),
                                    gate=os.path.join(folder, rows[ident]["file"]),
                                    rtl=os.path.join(run.ROOT, "rtl"))
    with open(os.path.join(folder, ident + ".eqy"), "w") as handle:
        handle.write(text)
    code = subprocess.run(["eqy", "-f", ident + ".eqy"], cwd=folder,
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    print("%s: %s" % (ident, "equivalent" if code == 0 else "not proved (eqy exit %d)" % code))
    failed += code != 0
print("%d passed, %d failed" % (len(args.ids) - failed, failed))
sys.exit(1 if failed else 0)
