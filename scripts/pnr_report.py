#!/usr/bin/env python3
import os
import re
import sys

FIELDS = ["cells", "area", "routed_nets", "unrouted_nets", "setup_WC", "hold_WC",
          "setup_BC", "hold_BC"]
# Units that hold the input FIFO also report its bounded clock crossing
CROSSING_FIELDS = ["crossing_WC", "crossing_BC"]
CROSSING_UNITS = ["fe_input", "baseband"]
SUMMARY_LINE = re.compile(r"^signoff (\w+) (-?[0-9]+(?:\.[0-9]+)?)$")
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.")
PORT_DELAY = re.compile(r"^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{(\w+)\}\] "
                        r"-(min|max) ")
STEPS = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route",
         "6_report"]


def read_unit(work, unit):
    design = "ml_" + unit
    reports = os.path.join(work, "reports", "asap7", design, "base")
    logs = os.path.join(work, "logs", "asap7", design, "base")
    errors = []
    figures = {}
    fields = FIELDS + (CROSSING_FIELDS if unit in CROSSING_UNITS else [])

    summary = os.path.join(reports, "signoff.rpt")
    if not os.path.exists(summary):
        return figures, ["missing " + summary]
    final = os.path.join(work, "results", "asap7", design, "base", "6_final.odb")
    if not os.path.exists(final):
        errors.append("missing " + final)
    elif os.path.getmtime(summary) < os.path.getmtime(final):
        errors.append("%s is older than %s" % (summary, final))
    for line in open(summary):
        line = line.rstrip("\n")
        match = SUMMARY_LINE.match(line)
        if not match or match.group(1) not in fields:
            errors.append("unparsed line in %s: %r" % (summary, line))
            continue
        figures[match.group(1)] = float(match.group(2))
    for field in fields:
        if field not in figures:
            errors.append("no %s in %s" % (field, summary))

    drc = os.path.join(reports, "5_route_drc.rpt")
    if os.path.exists(drc):
        figures["drc"] = sum(1 for line in open(drc) if line.startswith("violation type:"))
    else:
        errors.append("missing " + drc)

    # A receiving port may be credited no more hold time than every driving port
    # keeps, as the constraints apply them to the final database.
    sdc = os.path.join(work, "results", "asap7", design, "base", "6_final.sdc")
    credits = []
    guarantees = []
    if os.path.exists(sdc):
        for line in open(sdc):
            if not line.startswith(("set_input_delay", "set_output_delay")):
                continue
            match = PORT_DELAY.match(line)
            if not match:
                errors.append("unparsed line in %s: %r" % (sdc, line.rstrip("\n")))
                continue
            kind, delay, clock, bound = match.groups()
            if clock != "clk_core" or bound != "min":
                continue
            if kind == "input":
                credits.append(float(delay))
            else:
                guarantees.append(-float(delay))
        if not credits or not guarantees:
            errors.append("no minimum port delays of clk_core in " + sdc)
        else:
            figures["hold_credit"] = max(credits)
            figures["hold_kept"] = min(guarantees)
    else:
        errors.append("missing " + sdc)

    seconds = 0.0
    peak = 0
    for step in STEPS:
        path = os.path.join(logs, step + ".log")
        if not os.path.exists(path):
            errors.append("missing " + path)
            continue
        times = [TIME_LINE.search(line) for line in open(path, errors="replace")]
        times = [t for t in times if t]
        if not times:
            errors.append("no run time in " + path)
    for name in sorted(os.listdir(logs)) if os.path.isdir(logs) else []:
        for line in open(os.path.join(logs, name), errors="replace"):
            match = TIME_LINE.search(line)
            if match:
                hours, minutes, secs, kilobytes = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kilobytes))
    figures["minutes"] = seconds / 60
    figures["peak_gb"] = peak / 1024 / 1024

    if not errors:
        if figures["unrouted_nets"] > 0:
            errors.append("%d unrouted nets" % figures["unrouted_nets"])
        if figures["drc"] > 0:
            errors.append("%d DRC violations" % figures["drc"])
        if figures["hold_credit"] > figures["hold_kept"]:
            errors.append("inputs credited %.1f ps of hold, outputs keep %.1f ps" %
                          (figures["hold_credit"], figures["hold_kept"]))
        for field in ["setup_WC", "hold_WC", "setup_BC", "hold_BC"] + fields[len(FIELDS):]:
            if figures[field] < 0:
                errors.append("negative %s slack %.1f ps" % (field.replace("_", " at "),
                                                             figures[field]))
    return figures, errors


def main():
    work = sys.argv[1]
    units = sys.argv[2:]
    if not units:
        sys.exit("pnr_report: no unit given")
    header = "%-12s %7s %9s %8s %8s %8s %8s %11s %5s %7s %6s %6s  %s" % (
        "unit", "cells", "area_um2", "setupWC", "holdWC", "setupBC", "holdBC", "portHold",
        "drc", "nets", "min", "peakGB", "result")
    print(header)
    failed = 0
    for unit in units:
        figures, errors = read_unit(work, unit)

        def get(key, form):
            return form % figures[key] if key in figures else "-"

        port_hold = "-"
        if "hold_credit" in figures:
            port_hold = "%.1f/%.1f" % (figures["hold_credit"], figures["hold_kept"])
        print("%-12s %7s %9s %8s %8s %8s %8s %11s %5s %7s %6s %6s  %s" % (
            unit, get("cells", "%d"), get("area", "%.0f"), get("setup_WC", "%.1f"),
            get("hold_WC", "%.1f"), get("setup_BC", "%.1f"), get("hold_BC", "%.1f"),
            port_hold, get("drc", "%d"), get("routed_nets", "%d"), get("minutes", "%.0f"),
            get("peak_gb", "%.1f"), "pass" if not errors else "FAIL"))
        if "crossing_WC" in figures and "crossing_BC" in figures:
            print("  %s: clock crossing slack %.1f / %.1f ps" % (
                unit, figures["crossing_WC"], figures["crossing_BC"]))
        for error in errors:
            print("  %s: %s" % (unit, error))
        failed += bool(errors)
    print("%d of %d units pass" % (len(units) - failed, len(units)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
