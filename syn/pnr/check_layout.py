#!/usr/bin/env python3
# ============================================================================
# check_layout.py : pass or fail of the routed layout
# ============================================================================
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack\s+\((MET|VIOLATED)\)", re.M)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_layout.py REPORTS_DIR RESULTS_DIR [CLOCK ...]")
    reports = Path(sys.argv[1])
    results = Path(sys.argv[2])
    clocks = sys.argv[3:] or ["sort_clk", "link_clk"]
    faults = []
    rows = []

    def read(path):
        if not path.is_file():
            faults.append(f"missing report {path}")
            return None
        return path.read_text(errors="replace")

    # Routed netlist and layout
    for name in ("6_final.v", "6_final.def", "6_final.odb"):
        if not (results / name).is_file():
            faults.append(f"missing result {results / name}")

    # Worst setup and hold path of each corner
    for corner in CORNERS:
        for check in ("setup", "hold"):
            text = read(reports / f"6_final_{check}_{corner}.rpt")
            if text is None:
                continue
            for clock in clocks:
                if f"Path Group: {clock}" not in text:
                    faults.append(f"no {clock} path in the {check} report of corner {corner}")
            found = SLACK.findall(text)
            if not found:
                faults.append(f"no slack line in the {check} report of corner {corner}")
                continue
            slack = min(float(value) for value, _ in found)
            rows.append((f"{check} slack {corner}", f"{slack:.1f} ps"))
            if slack < 0:
                faults.append(f"negative {check} slack {slack} ps at corner {corner}")

    # Unrouted nets
    text = read(reports / "6_final_nets.rpt")
    if text is not None:
        fields = dict(re.findall(r"^(signal nets|unrouted nets|design routed) (\S+)$", text, re.M))
        if len(fields) != 3:
            faults.append("the net report lacks a section")
        else:
            rows.append(("signal nets", fields["signal nets"]))
            rows.append(("unrouted nets", fields["unrouted nets"]))
            if fields["unrouted nets"] != "0" or fields["design routed"] != "yes":
                faults.append(f"{fields['unrouted nets']} unrouted nets, routed {fields['design routed']}")

    # Router DRC violations
    text = read(reports / "5_route_drc.rpt")
    if text is not None:
        violations = len(re.findall(r"^\s*violation type", text, re.M))
        rows.append(("router DRC violations", str(violations)))
        if violations:
            faults.append(f"{violations} router DRC violations")

    # Final report sections of the flow
    text = read(reports / "6_finish.rpt")
    if text is not None:
        for section in ("report_tns", "report_wns", "report_worst_slack",
                        "setup violation count", "hold violation count"):
            if section not in text:
                faults.append(f"6_finish.rpt lacks the section {section}")
        for kind in ("setup", "hold"):
            match = re.search(rf"^{kind} violation count (\d+)$", text, re.M)
            if match is None:
                faults.append(f"6_finish.rpt has no {kind} violation count")
            elif match.group(1) != "0":
                faults.append(f"{match.group(1)} {kind} violations in 6_finish.rpt")

    for name, value in rows:
        print(f"{name:<24} {value}")
    for fault in faults:
        print(f"layout: {fault}")
    if faults:
        sys.exit(1)
    print("layout: passed")


if __name__ == "__main__":
    main()
