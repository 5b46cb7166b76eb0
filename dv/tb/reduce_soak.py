#!/usr/bin/env python3
# =============================================================================
# reduce_soak.py : smallest job list of a failing soak seed
# =============================================================================

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import gen_case  # noqa: E402


def seed_number(name):
    """The random initial state seed of run_top.sh and run_soak.sh (POSIX cksum)."""
    text = subprocess.run(["cksum"], input=name.encode(), capture_output=True, check=True).stdout
    return int(text.split()[0]) % 2147483646 + 1


class Trial:
    def __init__(self, args, base, plusargs):
        self.args = args
        self.base = base
        self.plusargs = plusargs
        self.count = 0
        self.binary = os.path.join(args.build, f"tb_{args.config}", "Vptd_tb_top")
        self.workdir = os.path.join(args.build, f"soak_{args.config}", f"{args.seed}_reduce")

    # The smallest failing list so far stays on disk, so a reduction cut
    # short still leaves a case
    def keep(self, jobs):
        with open(os.path.join(self.workdir, "reduced.json"), "w") as dst:
            json.dump(dict(self.base, jobs=jobs), dst, indent=1)

    def fails(self, jobs):
        self.count += 1
        definition = json.loads(json.dumps(dict(self.base, jobs=jobs)))
        casedir = os.path.join(self.workdir, "case")
        shutil.rmtree(casedir, ignore_errors=True)

        # Deleting a job can leave a reloaded slot without its drain
        try:
            gen_case.generate(definition, casedir)
        except ValueError:
            return False
        command = [self.binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed_number(self.args.seed)}",
                   f"+test={self.args.seed}", f"+case={casedir}"] + self.plusargs
        run = subprocess.run(command, capture_output=True, text=True, timeout=self.args.timeout)
        failed = re.search(self.args.pattern, run.stdout + run.stderr) is not None
        print(f"trial {self.count}: {len(jobs)} jobs, {'fails' if failed else 'passes'}", flush=True)
        return failed


def main():
    parser = argparse.ArgumentParser(description="Delete jobs of a failing soak seed while it still fails.")
    parser.add_argument("seed", help="seed name, for example soak_0006")
    parser.add_argument("pattern", help="regular expression of the failure in the run log")
    parser.add_argument("--build", default="build")
    parser.add_argument("--config", default="default", choices=("default", "minimal"))
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    seeddir = os.path.join(args.build, f"soak_{args.config}", args.seed)
    with open(os.path.join(seeddir, "definition.json")) as src:
        base = json.load(src)
    with open(os.path.join(seeddir, "plusargs.txt")) as src:
        plusargs = [arg for arg in src.read().split() if not arg.startswith("+reset")]
    trial = Trial(args, base, plusargs)
    jobs = base["jobs"]
    if not trial.fails(jobs):
        sys.exit(f"{args.seed} does not fail without its reset")

    # Delete runs of jobs, halving the run length when none can go
    size = max(1, len(jobs) // 2)
    while True:
        start = 0
        while start < len(jobs) and len(jobs) > 1:
            candidate = jobs[:start] + jobs[start + size:]

            # Drains of deleted jobs move to the job before them, and so does
            # the last ring move among them
            deleted = jobs[start:start + size]
            if start > 0 and any(job.get("wait_after") for job in deleted):
                candidate[start - 1] = dict(candidate[start - 1], wait_after=True)
            moves = [job["move"] for job in deleted if "move" in job]
            if start > 0 and moves and "move" not in candidate[start - 1]:
                candidate[start - 1] = dict(candidate[start - 1], move=moves[-1])
            if candidate and trial.fails(candidate):
                jobs = candidate
                trial.keep(jobs)
            else:
                start += size
        if size == 1:
            break
        size = max(1, size // 2)

    out = os.path.join(trial.workdir, "reduced.json")
    trial.keep(jobs)
    print(f"{args.seed}: {len(jobs)} jobs left after {trial.count} trials, in {out}")


if __name__ == "__main__":
    main()
