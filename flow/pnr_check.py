#!/usr/bin/env python3
"""Sign-off check of one make pnr run: every net routed, no router DRC
violation, no negative setup or hold slack at each corner, every port and
endpoint constrained. Usage: pnr_check.py <flow work folder>."""
import glob
import json
import os
import re
import subprocess
import sys
import tempfile

# The stock reports give the worst slack over all corners only, so the final
# database is timed again here, per corner, with the flow's own libraries,
# constraints and extracted parasitics.
STA_SCRIPT = """\
define_corners {corners}
{liberty}
read_db {results}/6_final.odb
read_sdc {results}/6_final.sdc
read_spef {results}/6_final.spef
set_propagated_clock [all_clocks]
sta::redirect_string_begin
check_setup
puts "pnr_check constraints [string map {{"\\n" "; "}} [string trim [sta::redirect_string_end]]]"
foreach corner {{{corners}}} {{
  set setup [sta::worst_slack -corner $corner -max]
  puts "pnr_check slack $corner $setup [sta::worst_slack -corner $corner -min]"
}}
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {{
  if {{[$net isSpecial] || [$net getSigType] in {{POWER GROUND}}}} continue
  if {{[llength [$net getITerms]] + [llength [$net getBTerms]] < 2}} continue
  incr signal_nets
  if {{[$net getWire] eq "NULL"}} {{ incr unrouted }}
}}
puts "pnr_check nets $signal_nets $unrouted [design_is_routed]"
"""
# A slack this large means no constrained path was found at all.
NO_PATH_SLACK = 1e20
# The flow rounds its own figures; a larger gap means a different analysis.
SLACK_AGREEMENT = 0.01
STA_TIMEOUT = 900
errors = []


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read()
    except OSError as error:
        errors.append(f"cannot read {path}: {error.strerror}")
        return ""


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        errors.append(f"no {what}")
        return None
    return found[-1]


def metric(metrics, key):
    if not isinstance(metrics.get(key), (int, float)):
        errors.append(f"no metric {key}")
        return None
    return metrics[key]


def load_json(path):
    try:
        return json.loads(read(path) or "{}")
    except ValueError:
        errors.append(f"cannot parse {path}")
        return {}


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_check.py <flow work folder>")
    work = os.path.abspath(sys.argv[1])
    runs = glob.glob(os.path.join(work, "logs", "*", "*", "*", "6_report.json"))
    if len(runs) != 1:
        sys.exit(f"pnr_check: FAIL, {len(runs)} finished runs under {work}, expected 1")
    logs = os.path.dirname(runs[0])
    platform, design, variant = logs.split(os.sep)[-3:]
    reports = os.path.join(work, "reports", platform, design, variant)
    results = os.path.join(work, "results", platform, design, variant)

    synth_cells = last_match(r"^\s*(\d+)\s+\S+\s+cells$",
                             read(os.path.join(reports, "synth_stat.txt")), "cell count in synth_stat.txt")
    finish = load_json(os.path.join(logs, "6_report.json"))
    cells = metric(finish, "finish__design__instance__count__stdcell")
    area = metric(finish, "finish__design__instance__area__stdcell")
    utilization = metric(finish, "finish__design__instance__utilization")
    flow_setup = metric(finish, "finish__timing__setup__ws")
    flow_hold = metric(finish, "finish__timing__hold__ws")

    route_log = read(os.path.join(logs, "5_2_route.log"))
    if "[INFO DRT-0198] Complete detail routing." not in route_log:
        errors.append("the detailed router did not complete")
    drc = last_match(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", route_log,
                     "violation count in 5_2_route.log")
    drc_metric = metric(load_json(os.path.join(logs, "5_2_route.json")), "detailedroute__route__drc_errors")
    if drc is not None and drc_metric is not None and int(drc) != drc_metric:
        errors.append(f"router log says {drc} DRC violations, its metrics {drc_metric}")

    libraries = re.findall(r"^read_liberty -corner (\S+) (\S+)$", read(os.path.join(logs, "6_report.log")),
                           re.MULTILINE)
    corners = list(dict.fromkeys(corner for corner, _ in libraries))
    for needed in ("slow", "fast"):
        if needed not in corners:
            errors.append(f"the final report has no {needed} corner")

    slacks = {}
    nets = None
    constraints = None
    if corners:
        script = STA_SCRIPT.format(corners=" ".join(corners), results=results,
                                   liberty="\n".join(f"read_liberty -corner {c} {lib}" for c, lib in libraries))
        with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as handle:
            handle.write(script)
        try:
            run = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", handle.name],
                                 capture_output=True, text=True, timeout=STA_TIMEOUT, check=False)
            output = run.stdout
            if run.returncode != 0:
                errors.append(f"openroad exited with {run.returncode}: {(run.stdout + run.stderr).strip()[-500:]}")
        except (OSError, subprocess.TimeoutExpired) as error:
            errors.append(f"openroad did not run: {error}")
            output = ""
        finally:
            os.unlink(handle.name)
        for corner, setup, hold in re.findall(r"^pnr_check slack (\S+) (\S+) (\S+)$", output, re.MULTILINE):
            try:
                slacks[corner] = (float(setup), float(hold))
            except ValueError:
                errors.append(f"cannot parse the slack at {corner}: {setup} {hold}")
        nets = last_match(r"^pnr_check nets (\d+) (\d+) ([01])$", output, "net count from openroad")
        constraints = last_match(r"^pnr_check constraints ?(.*)$", output, "constraint check from openroad")

    for corner in corners:
        if corner not in slacks:
            errors.append(f"no slack at the {corner} corner")
            continue
        for kind, slack in zip(("setup", "hold"), slacks[corner]):
            if not slack >= 0 or slack > NO_PATH_SLACK:
                errors.append(f"{kind} slack at the {corner} corner is {slack}")
    for kind, index, flow_slack in (("setup", 0, flow_setup), ("hold", 1, flow_hold)):
        if flow_slack is not None and len(slacks) == len(corners) and slacks:
            worst = min(pair[index] for pair in slacks.values())
            if abs(worst - flow_slack) > SLACK_AGREEMENT:
                errors.append(f"worst {kind} slack {worst:.3f} ns differs from the flow's {flow_slack:.3f} ns")
    if nets is not None and (int(nets[0]) == 0 or int(nets[1]) != 0 or nets[2] != "1"):
        errors.append(f"{nets[1]} of {nets[0]} signal nets unrouted (design_is_routed {nets[2]})")
    if constraints:
        errors.append(f"constraint check: {constraints}")
    if drc is not None and int(drc) != 0:
        errors.append(f"{drc} router DRC violations")

    print(f"pnr_check: {design} on {platform}, {work}")
    for corner, (setup, hold) in slacks.items():
        print(f"  {corner:5} corner: worst setup slack {setup:+.3f} ns, worst hold slack {hold:+.3f} ns")
    print(f"  router DRC violations: {drc}")
    if nets is not None:
        print(f"  unrouted signal nets: {nets[1]} of {nets[0]}")
    if None not in (cells, area, utilization):
        print(f"  cells: {synth_cells} after synthesis, {cells} after layout (tap cells and buffers"
              f" included), {area:.0f} um2, {100 * utilization:.0f} % utilization")
    for error in errors:
        print(f"  FAIL: {error}")
    print("pnr_check: FAIL" if errors else "pnr_check: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
