#!/usr/bin/env python3
import json
import pathlib
import sys

RESET_FIGURES = ["reset_setup_slack_ps_WC", "reset_hold_slack_ps_WC", "reset_setup_slack_ps_BC",
                 "reset_hold_slack_ps_BC"]
FIGURES = ["cells", "macros", "hold_buffers", "unrouted_nets", "setup_slack_ps_WC",
           "hold_slack_ps_WC", "setup_slack_ps_BC", "hold_slack_ps_BC"] + RESET_FIGURES
LATENCY_FIGURES = ["insertion_max_ps", "insertion_min_ps"]
COLUMNS = ["cells", "macros", "area_um2", "setup_slack_ps_WC", "hold_slack_ps_WC",
           "setup_slack_ps_BC", "hold_slack_ps_BC", "drc", "unrouted_nets", "hold_inserted",
           "hold_buffers", "insertion_max_ps", "insertion_min_ps"] + RESET_FIGURES + ["seconds"]
HEADINGS = ["cells", "macros", "area_um2", "setup_WC", "hold_WC", "setup_BC", "hold_BC",
            "drc", "unrouted", "hold_ins", "hold_left", "clk_max", "clk_min",
            "rst_su_WC", "rst_ho_WC", "rst_su_BC", "rst_ho_BC", "seconds"]
# Stages whose timing repair pads hold, each with the prefix of its metrics.
# A stage records the count only where its repair inserted hold buffers.
HOLD_STAGES = {"2_1_floorplan": "floorplan", "4_1_cts": "cts", "5_1_grt": "globalroute"}


def hold_inserted(logs):
    """Hold buffers that the flow's metrics give as inserted, over its repairs."""
    total = 0
    for stage, prefix in HOLD_STAGES.items():
        metrics = json.loads((logs / f"{stage}.json").read_text())
        total += int(metrics.get(f"{prefix}__design__instance__count__hold_buffer", 0))
    return total


def read_block(folder):
    top = "skr_" + folder.name
    reports = folder / "flow" / "reports" / "asap7" / top / "base"
    logs = folder / "flow" / "logs" / "asap7" / top / "base"
    values = {}

    figures_path = reports / "6_figures.rpt"
    for number, line in enumerate(figures_path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in FIGURES:
            raise ValueError(f"{figures_path}:{number}: cannot parse '{line}'")
        values[words[0]] = float(words[1])

    latency_path = reports / "6_port_latency.rpt"
    for number, line in enumerate(latency_path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in LATENCY_FIGURES:
            raise ValueError(f"{latency_path}:{number}: cannot parse '{line}'")
        values[words[0]] = float(words[1])

    route = json.loads((logs / "5_2_route.json").read_text())
    values["drc"] = float(route["detailedroute__route__drc_errors"])
    drc_lines = (reports / "5_route_drc.rpt").read_text().count("violation type")
    if drc_lines != values["drc"]:
        raise ValueError(f"{top}: router counts {values['drc']:.0f} violations, its report {drc_lines}")

    # A hold buffer is never put in by another step, so the routed design
    # cannot hold more of them than the repairs inserted.
    values["hold_inserted"] = float(hold_inserted(logs))
    if values["hold_buffers"] > values["hold_inserted"]:
        raise ValueError(f"{top}: {values['hold_buffers']:.0f} hold buffers in the design, "
                         f"{values['hold_inserted']:.0f} inserted by the flow's metrics")

    finish = json.loads((logs / "6_report.json").read_text())
    values["area_um2"] = float(finish["finish__design__instance__area"])
    values["seconds"] = float((folder / "seconds.txt").read_text())

    missing = [name for name in COLUMNS if name not in values]
    if missing:
        raise ValueError(f"{top}: no figure for {' '.join(missing)}")
    return top, values


def route_note(folder):
    route = folder / "flow" / "logs" / "asap7" / ("skr_" + folder.name) / "base" / "5_2_route.json"
    try:
        count = json.loads(route.read_text())["detailedroute__route__drc_errors"]
    except (OSError, KeyError, ValueError):
        return ""
    return f" (the router left {count} violations)"


def main():
    status = 0
    print("slacks and clock insertion (largest, least) in ps, hold buffers inserted by the flow and")
    print("left in the routed design, worst setup and hold slack from the reset, run time in seconds")
    print(f"{'top':18}" + "".join(f"{name:>10}" for name in HEADINGS))
    for argument in sys.argv[1:]:
        folder = pathlib.Path(argument)
        try:
            top, values = read_block(folder)
        except (OSError, KeyError, ValueError) as error:
            print(f"skr_{folder.name:14} FAILED: {error}{route_note(folder)}")
            status = 1
            continue
        row = "".join(f"{values[name]:>10.1f}" if name.endswith("_ps") or "slack" in name
                      or name == "area_um2"
                      else f"{values[name]:>10.0f}" for name in COLUMNS)
        verdict = ""
        if any(values[name] < 0 for name in COLUMNS) or values["drc"] > 0 or values["unrouted_nets"] > 0:
            verdict = "  FAILED"
            status = 1
        print(f"{top:18}{row}{verdict}")
    return status


if __name__ == "__main__":
    sys.exit(main())
