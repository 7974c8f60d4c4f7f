#!/usr/bin/env python3
"""Collect the layout reports of each unit into pnr_summary.txt."""

import json
import re
import sys
from pathlib import Path

CHECKS = ("setup_wc", "setup_bc", "hold_wc", "hold_bc")
MACRO_PIN = re.compile(r"^\s.*?[v^]\s+(\S+/\S+)\s+\(fake\w+\)", re.MULTILINE)


def flow_dir(root, unit, kind):
    return root / unit / kind / "asap7" / unit / "base"


def read_fields(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    if fields.get("complete") != "yes":
        raise ValueError(f"{path}: incomplete")
    return fields


def read_check(folder, check):
    """Worst slack, its end points and the failing endpoints of one check at one corner."""
    report = folder / f"{check}.rpt"
    violations = folder / f"{check.replace('_', '_violations_')}.rpt"
    for path in (report, violations):
        if not path.is_file():
            raise ValueError(f"{path} is missing")
    text = report.read_text()
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.MULTILINE)
    start = re.search(r"^Startpoint: (\S+)", text, re.MULTILINE)
    end = re.search(r"^Endpoint: (\S+)", text, re.MULTILINE)
    if not slack:
        return {f"{check}_slack": "none"}
    return {
        f"{check}_slack": slack.group(1),
        f"{check}_start": start.group(1) if start else "-",
        f"{check}_end": end.group(1) if end else "-",
        f"{check}_violations": str(violations.read_text().count("(VIOLATED)")),
    }


def read_macro_hold(folder, corner):
    """Worst hold slack at a macro input pin, with its start and end point."""
    path = folder / f"hold_macro_{corner}.rpt"
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    text = path.read_text()
    if text.startswith("No macro input pins."):
        return "no macros"
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.MULTILINE)
    start = re.search(r"^Startpoint: (\S+)", text, re.MULTILINE)
    end = re.search(r"^Endpoint: (\S+)", text, re.MULTILINE)
    pins = MACRO_PIN.findall(text.split("data arrival time")[0])
    if not slack or not start or not end:
        raise ValueError(f"{path}: no hold path")
    return f"{slack.group(1)} ps, {start.group(1)} -> {pins[-1] if pins else end.group(1)}"


def read_macro_groups(folder, corner):
    """Pin count and worst hold path of each macro pin bus, worst first."""
    text = (folder / f"hold_macro_{corner}.rpt").read_text()
    if text.startswith("No macro input pins."):
        return []
    groups = {}
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.MULTILINE)[1:]:
        start = re.match(r"Startpoint: (\S+)", block).group(1)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block, re.MULTILINE)
        pins = MACRO_PIN.findall(block.split("data arrival time")[0])
        if not slack or not pins:
            raise ValueError(f"hold_macro_{corner}.rpt: unparsed path from {start}")
        pin = pins[-1]
        key = re.sub(r"\[\d+\]$", "", pin)
        value = float(slack.group(1))
        count, worst = groups.get(key, (0, None))
        if worst is None or value < worst[0]:
            worst = (value, start, pin)
        groups[key] = (count + 1, worst)
    return [
        f"{key} {count} pins, worst {worst[0]:.1f} ps from {worst[1]} to {worst[2]}"
        for key, (count, worst) in sorted(groups.items(), key=lambda item: item[1][1][0])
    ]


def read_metric(path, key):
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ValueError(f"{path}: no {key}")
    return metrics[key]


def read_power(path):
    found = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", path.read_text(), re.MULTILINE)
    if not found:
        raise ValueError(f"{path}: no total power")
    return float(found.group(4))


def read_latency(path):
    """Insertion delay of each built clock tree, from the rising edge of its clock."""
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    trees = []
    for block in re.split(r"^Clock ", path.read_text(), flags=re.MULTILINE)[1:]:
        name = block.split()[0]
        found = re.search(r"^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$", block, re.MULTILINE)
        if found:
            trees.append(f"{name} {found.group(1)} to {found.group(2)} ps")
    if not trees:
        raise ValueError(f"{path}: no clock latency")
    return ", ".join(trees)


def read_unconstrained(path):
    found = re.search(r"There (?:are|is) (\d+) unconstrained endpoints?", path.read_text())
    return int(found.group(1)) if found else 0


def unit_result(root, unit):
    logs = flow_dir(root, unit, "logs")
    timing = root / unit / "pnr_timing.txt"
    for path in (timing, logs / "5_2_route.json", logs / "6_report.json"):
        if not path.is_file():
            raise ValueError(f"{path} is missing")
    fields = read_fields(timing)
    for check in CHECKS:
        fields.update(read_check(root / unit, check))
    report = logs / "6_report.json"
    fields["drc"] = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    fields["cells"] = int(read_metric(report, "finish__design__instance__count__stdcell"))
    fields["cell_area"] = float(read_metric(report, "finish__design__instance__area__stdcell"))
    fields["macros"] = int(read_metric(report, "finish__design__instance__count__macros"))
    fields["macro_area"] = float(read_metric(report, "finish__design__instance__area__macros"))
    fields["utilization"] = 100 * float(read_metric(report, "finish__design__instance__utilization"))
    fields["power_wc"] = read_power(root / unit / "power_wc.rpt")
    fields["power_bc"] = read_power(root / unit / "power_bc.rpt")
    fields["unconstrained"] = read_unconstrained(root / unit / "check_setup.rpt")
    for corner in ("wc", "bc"):
        fields[f"macro_hold_{corner}"] = read_macro_hold(root / unit, corner)
        fields[f"macro_groups_{corner}"] = read_macro_groups(root / unit, corner)
        fields[f"latency_{corner}"] = read_latency(root / unit / f"clock_latency_{corner}.rpt")
    return fields


def global_route_summary(folder):
    """Timing of a unit on its global routes, for a layout whose routing did not end."""
    fields = read_fields(folder / "pnr_timing.txt")
    if fields.get("stage") != "grt":
        raise ValueError(f"{folder}: not timed on global routes")
    lines = [
        f"{fields['unit']} timed on its global routes, with estimated parasitics and",
        "propagated clocks. This is no layout result: detailed routing did not end.",
        "",
    ]
    failures = []
    for check in CHECKS:
        result = read_check(folder, check)
        slack = result[f"{check}_slack"]
        if slack == "none":
            failures.append(f"no constrained {check} path")
            continue
        lines.append(
            f"{check:<9} {slack:>8} ps, {result[check + '_violations']} failing endpoints, "
            f"worst {result[check + '_start']} -> {result[check + '_end']}"
        )
        if float(slack) < 0:
            failures.append(f"{check} slack {slack} ps")
    lines.append("")
    for corner in ("wc", "bc"):
        lines.append(f"tree {corner.upper()}  {read_latency(folder / f'clock_latency_{corner}.rpt')}")
    lines += ["", "Worst hold at a macro input pin:"]
    for corner in ("wc", "bc"):
        lines.append(f"{corner.upper()}  {read_macro_hold(folder, corner)}")
    lines += ["", "Hold at the macro input pins by macro and pin bus, worst first:"]
    for corner in ("wc", "bc"):
        lines += [f"{corner.upper()}  {group}" for group in read_macro_groups(folder, corner)]
    lines += ["", *(["Failures:", *failures] if failures else ["Every check met."]), ""]
    summary = "\n".join(lines)
    (folder / "grt_summary.txt").write_text(summary)
    print(summary)
    return len(failures) == 0


def main():
    if sys.argv[1] == "--global-route":
        try:
            passed = global_route_summary(Path(sys.argv[2]))
        except (OSError, ValueError) as error:
            print(f"make pnr-grt-sta: {error}", file=sys.stderr)
            sys.exit(1)
        sys.exit(0 if passed else 1)
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    macro_rows = []
    macro_group_rows = []
    latency_rows = []
    failures = []
    header = (
        f"{'unit':<14} {'setup_wc':>9} {'setup_bc':>9} {'hold_wc':>8} {'hold_bc':>8} "
        f"{'drc':>5} {'unrouted':>8} {'cells':>7} {'cell_um2':>9} {'macros':>6} "
        f"{'macro_um2':>10} {'util_%':>6} {'mW_wc':>7} {'mW_bc':>7}"
    )
    for unit in units:
        try:
            fields = unit_result(root, unit)
        except (OSError, ValueError, json.JSONDecodeError) as error:
            rows.append(f"{unit:<14} failed: {error}")
            failures.append(f"{unit}: {error}")
            continue
        for check in CHECKS:
            slack = fields[f"{check}_slack"]
            if slack == "none":
                failures.append(f"{unit}: no constrained {check} path")
            elif float(slack) < 0:
                failures.append(
                    f"{unit}: {check} slack {slack} ps at {fields[check + '_violations']} "
                    f"endpoints, worst {fields[check + '_start']} -> {fields[check + '_end']}"
                )
        if fields["drc"] > 0:
            failures.append(f"{unit}: {fields['drc']} DRC violations after routing")
        if int(fields["unrouted_nets"]) > 0:
            failures.append(f"{unit}: {fields['unrouted_nets']} nets not routed")
        if fields["unconstrained"] > 0:
            failures.append(f"{unit}: {fields['unconstrained']} unconstrained endpoints")
        for corner in ("wc", "bc"):
            macro_rows.append(f"{unit:<14} {corner.upper()}  {fields['macro_hold_' + corner]}")
            for group in fields["macro_groups_" + corner]:
                macro_group_rows.append(f"{unit:<14} {corner.upper()}  {group}")
            latency_rows.append(f"{unit:<14} {corner.upper()}  {fields['latency_' + corner]}")
        rows.append(
            f"{unit:<14} {fields['setup_wc_slack']:>9} {fields['setup_bc_slack']:>9} "
            f"{fields['hold_wc_slack']:>8} {fields['hold_bc_slack']:>8} {fields['drc']:>5} "
            f"{fields['unrouted_nets']:>8} {fields['cells']:>7} {fields['cell_area']:>9.1f} "
            f"{fields['macros']:>6} {fields['macro_area']:>10.1f} {fields['utilization']:>6.1f} "
            f"{1000 * fields['power_wc']:>7.2f} {1000 * fields['power_bc']:>7.2f}"
        )

    lines = [
        "Layout on ASAP7 by the stock flow, timed after routing with extracted parasitics",
        "and propagated clocks. Slack in ps at the slow (WC) and fast (BC) corners, drc is",
        "the router's violation count, and power is the total at each corner in mW.",
        "",
        header,
        "-" * len(header),
        *rows,
        "",
        "Worst hold at a macro input pin:",
        *macro_rows,
        "",
        "Hold at the macro input pins by macro and pin bus, worst first:",
        *(macro_group_rows or ["none"]),
        "",
        "Clock insertion delay at the register pins, shortest to longest:",
        *latency_rows,
        "",
    ]
    lines += ["Failures:", *failures, ""] if failures else ["Every unit met its checks.", ""]
    summary = "\n".join(lines)
    (root / "pnr_summary.txt").write_text(summary)
    print(summary)
    if failures:
        print(f"make pnr: {len(failures)} failures", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
