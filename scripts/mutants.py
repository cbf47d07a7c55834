#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of the repository and never",
    "# to the product. Columns: id, unit, class, file, line, tests, old text, new text.",
]

# UNITS AND THEIR CATCHING TESTS
UNITS = {
    "ml_fe": (["rtl/fe/"], "fe_seed1"),
    "ml_sched": (["rtl/sched/"], "sched_seed1"),
    "ml_corr": (["rtl/corr/"], "engine_random1"),
    "ml_cgen": (["rtl/cgen/ml_cgen.v", "rtl/cgen/ml_cgen_step.v"], "engine_random1"),
    "ml_cgen_slew": (["rtl/cgen/ml_cgen_slew"], "slew_model1"),
    "ml_host": (["rtl/host/"], "host_seed1"),
    "ml_loop": (["rtl/loop/"], "loop_smoke_isa,loop_smoke_dumps,loop_smoke_mailbox,loop_smoke_limit,"
                "loop_smoke_halt,loop_smoke_units"),
    "ml_time": (["rtl/time/"], "time_basic,time_pps,time_event,time_latch"),
    "ml_fft": (["rtl/fft/"], "fft_random1,fft_directed"),
    "ml_acq": (["rtl/acq/"], "acq_jobs,acq_random1"),
    "ml_sym": (["rtl/sym/"], "sym_viterbi,sym_bit_sync,sym_lost_value,sym_detect_l2,"
               "sym_coded_uncoded,sym_stale,sym_registers"),
}

# OPERATORS, TRIED IN THIS ORDER ON A DRAWN LINE
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" \+ 1'b1", " + 1'b0"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" \^ ", " | "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|state|valid|ready|pending|busy|done|start|last|full|empty|enable|"
    r"request|grant|count|_n\b|case"
)
SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|module|endmodule|"
    r"`include|\.|\)|genvar|integer|for\b)"
)


def candidate_lines(paths):
    for path in sorted(paths):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//")[0].rstrip()
                if not body or SKIP.match(body) or "<=" not in body and "=" not in body:
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, body):
                        new = re.sub(pattern, replacement, body, count=1)
                        yield path, number, body.strip(), new.strip()
                        break


def unit_files(prefixes):
    files = []
    for root, _, names in os.walk("rtl"):
        for name in names:
            path = os.path.join(root, name)
            if path.endswith(".v") and any(path.startswith(p) for p in prefixes):
                files.append(path)
    return files


def shuffled(items, seed):
    keys = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    source = f"/tmp/mutant-source-{seed}"
    with open(source, "w") as handle:
        handle.write((seed * 4096)[:1 << 20])
    order = subprocess.run(
        ["shuf", f"--random-source={source}"], input=keys, capture_output=True,
        text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                rows.append(text.rstrip("\n").split("\t"))
    return rows


def draw(args):
    rows = read_table()
    taken = {(r[3], r[6]) for r in rows}
    next_id = max([int(r[0][1:]) for r in rows], default=0) + 1
    added = []
    for unit in args.units:
        prefixes, test = UNITS[unit]
        pool = [c for c in candidate_lines(unit_files(prefixes)) if (c[0], c[2]) not in taken]
        want = {"control": (args.per_unit + 1) // 2, "data": args.per_unit // 2}
        for path, number, old, new in shuffled(pool, args.seed + unit):
            kind = "control" if CONTROL_WORDS.search(old) else "data"
            if want[kind] == 0:
                continue
            want[kind] -= 1
            added.append([f"M{next_id:02d}", unit, kind, path, str(number), test, old, new])
            next_id += 1
            if not any(want.values()):
                break
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        for row in rows + added:
            handle.write("\t".join(row) + "\n")
    print(f"drew {len(added)} mutants, {len(rows) + len(added)} in the table")


def run_one(row, root):
    ident, unit, _, path, number, test, old, new = row
    copy = os.path.join(root, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.readlines()
    # The drawn line is found by its text, nearest to where it was drawn.
    places = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if not places:
        return ident, "line gone"
    index = min(places, key=lambda i: abs(i + 1 - int(number)))
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    env = dict(os.environ, JOBS="2", BUILDS="1")
    result = subprocess.run(["scripts/run_tests.sh", *test.split(",")], cwd=copy, env=env,
                            capture_output=True, text=True)
    output = result.stdout + result.stderr
    # A build error or a wall-clock time-out is no kill. The testbenches' own
    # cycle watchdogs print TEST FAILED and count as one.
    if "build failed" in output or "missing binary" in output:
        verdict = "build error"
    elif "time-out after" in output:
        verdict = "time-out"
    elif result.returncode != 0:
        verdict = "killed"
    else:
        verdict = "survived"
    if verdict != "build error":
        shutil.rmtree(copy, ignore_errors=True)
    return ident, verdict


def run(args):
    rows = [r for r in read_table() if not args.only or r[0] in args.only]
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for text in handle:
                if text.strip() and not text.startswith("#"):
                    ident, reason = text.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    root = os.path.abspath("build/mutants")
    os.makedirs(root, exist_ok=True)
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max(1, (os.cpu_count() or 2) // 2)) as pool:
        for ident, verdict in pool.map(lambda r: run_one(r, root), rows):
            note = ""
            if verdict == "survived" and ident in waived:
                note = f" (waived: {waived[ident]})"
            elif verdict != "killed":
                failures += 1
            print(f"{ident} {verdict}{note}", flush=True)
    killed = sum(1 for _ in rows) - failures
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    draw_parser.add_argument("--per-unit", type=int, default=3)
    draw_parser.add_argument("--seed", default="mylonite")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("only", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
