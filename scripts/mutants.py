#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""

import argparse
import collections
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
ROOT = "build/mutants"
LIST = os.path.join(ROOT, "mutants.list")
PREPARED = os.path.join(ROOT, "prepared.tsv")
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
    "ml_cgen_weil": (["rtl/cgen/ml_cgen_weil"], "engine_l1c1"),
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

# Old and new text may carry lines of context before the mutated line, joined
# by a literal \n, when the mutated line alone is not unique in its file.
LINE_BREAK = "\\n"


def code(text):
    return text.split("//")[0].strip()


def candidate_lines(paths):
    for path in sorted(paths):
        with open(path) as handle:
            lines = handle.readlines()
        counts = collections.Counter(code(text) for text in lines)
        for number, text in enumerate(lines, 1):
            body = text.split("//")[0].rstrip()
            if not body or SKIP.match(body) or "<=" not in body and "=" not in body:
                continue
            if counts[body.strip()] > 1:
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
    os.makedirs("build", exist_ok=True)
    source = os.path.join("build", f"mutant-source-{seed}")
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


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for text in handle:
                if text.strip() and not text.startswith("#"):
                    ident, reason = text.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    return waived


def draw(args):
    rows = read_table()
    taken = {(r[3], r[6].split(LINE_BREAK)[-1]) for r in rows}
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


def locate(lines, old, new, hint):
    """Index of the first line of the row's old text, which must be unique."""
    old_lines = old.split(LINE_BREAK)
    new_lines = new.split(LINE_BREAK)
    if len(old_lines) != len(new_lines):
        raise ValueError("old and new text have different numbers of lines")
    codes = [code(text) for text in lines]
    span = len(old_lines)
    places = [i for i in range(len(lines) - span + 1) if codes[i:i + span] == old_lines]
    last = span - 1
    if not places:
        raise ValueError(f"old text is gone (row says line {hint})")
    if len(places) > 1:
        numbers = ", ".join(str(i + 1 + last) for i in places)
        raise ValueError(f"old text is on lines {numbers}, not unique (row says line {hint})")
    return places[0]


def apply_row(row, copy):
    ident, _, _, path, number, _, old, new = row
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.readlines()
    first = locate(lines, old, new, number)
    for offset, (before, after) in enumerate(zip(old.split(LINE_BREAK), new.split(LINE_BREAK))):
        if before != after:
            lines[first + offset] = lines[first + offset].replace(before, after, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)


def prepare(args):
    rows = [r for r in read_table() if not args.only or r[0] in args.only]
    missing = set(args.only) - {r[0] for r in rows}
    if missing:
        print(f"mutants: no rows {', '.join(sorted(missing))} in {TABLE}")
        return 1
    shutil.rmtree(ROOT, ignore_errors=True)
    os.makedirs(ROOT)
    jobs, prepared = [], []
    for row in rows:
        if len(row) != 8:
            prepared.append((row[0], "error: row has not eight columns"))
            continue
        copy = os.path.abspath(os.path.join(ROOT, row[0]))
        shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
        try:
            apply_row(row, copy)
        except ValueError as error:
            shutil.rmtree(copy, ignore_errors=True)
            prepared.append((row[0], f"error: {row[3]}: {error}"))
            continue
        jobs.append(f"{row[0]}\t{copy}\t{row[5]}")
        prepared.append((row[0], "ok"))
    with open(LIST, "w") as handle:
        handle.write("".join(line + "\n" for line in jobs))
    with open(PREPARED, "w") as handle:
        handle.write("".join(f"{ident}\t{state}\n" for ident, state in prepared))
    return 0


def report(args):
    waived = read_waivers()
    failures = 0
    with open(PREPARED) as handle:
        prepared = [text.rstrip("\n").split("\t", 1) for text in handle if text.strip()]
    for ident, state in prepared:
        if state == "ok":
            result = os.path.join(args.results, f"{ident}.result")
            verdict = open(result).read().strip() if os.path.exists(result) else "no result"
        else:
            verdict = state
        note = ""
        if verdict == "survived" and ident in waived:
            note = f" (waived: {waived[ident]})"
        elif not verdict.startswith("killed by "):
            failures += 1
        if verdict != "build error":
            shutil.rmtree(os.path.join(ROOT, ident), ignore_errors=True)
        print(f"{ident} {verdict}{note}", flush=True)
    print(f"mutants: {len(prepared) - failures} passed, {failures} failed")
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    return 1 if failures or not prepared else 0


def run(args):
    status = prepare(args)
    if status:
        return status
    env = dict(os.environ, MUTANT_LIST=LIST, MUTANTS_ONLY="yes")
    return subprocess.run(["scripts/run_tests.sh"], env=env).returncode


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    draw_parser.add_argument("--per-unit", type=int, default=3)
    draw_parser.add_argument("--seed", default="mylonite")
    for name in ("prepare", "run"):
        sub.add_parser(name).add_argument("only", nargs="*")
    report_parser = sub.add_parser("report")
    report_parser.add_argument("results")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return {"prepare": prepare, "report": report, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
