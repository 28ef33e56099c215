#!/usr/bin/env python3
"""Plant each fault of formal/faults.txt (or those numbered on the command line) in a scratch copy
and rerun the proof that must catch it.

The run is turned into BMC at the depth the table gives, without the
strengthening assertions, so that a caught fault is a real counterexample
from reset to one of the checker properties.
"""

import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SCRATCH = ROOT / "build" / "formal_faults"


def faults():
    for line in (ROOT / "formal" / "faults.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            yield [field.strip() for field in line.split(" | ")]


def main():
    caught = 0
    listed = list(faults())
    chosen = {int(arg) for arg in sys.argv[1:]} or set(range(1, len(listed) + 1))
    for number, (path, old, new, run, depth) in enumerate(listed, 1):
        if number not in chosen:
            continue
        copy = SCRATCH / str(number)
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        shutil.copytree(ROOT / "formal", copy / "formal")
        target = copy / path
        text = target.read_text()
        if text.count(old) != 1:
            print(f"fault {number}: old text found {text.count(old)} times in {path}")
            return 1
        target.write_text(text.replace(old, new))
        harness, task = run.split(":")
        sby = copy / "formal" / f"ksv_fv_{harness}.sby"
        spec = sby.read_text()
        spec = re.sub(rf"^{task}: mode \w+$", f"{task}: mode bmc", spec, flags=re.M)
        spec = re.sub(rf"^{task}: depth \d+$", f"{task}: depth {depth}", spec, flags=re.M)
        if "Strengthen" in (copy / "formal" / f"ksv_fv_{harness}.sv").read_text():
            spec = spec.replace("read_slang ", "read_slang -G Strengthen=0 ")
        sby.write_text(spec)
        start = time.time()
        log = subprocess.run(["sby", "-f", "-d", "run", f"ksv_fv_{harness}.sby", task],
                             cwd=copy / "formal", capture_output=True, text=True,
                             env={**os.environ, "TMPDIR": "/tmp"}).stdout
        failed = re.search(r"failed assertion \S+ at (\S+)", log)
        status_file = copy / "formal" / "run" / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "NOSTATUS"
        ok = status == "FAIL"
        caught += ok
        print(f"fault {number} {path} {run} bmc {depth} {status} {time.time() - start:.0f}s "
              f"{'caught by ' + failed.group(1) if ok and failed else 'NOT CAUGHT'}")
    print(f"{caught} of {len(chosen)} faults caught")
    return 0 if caught == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
