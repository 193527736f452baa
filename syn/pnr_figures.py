#!/usr/bin/env python3
import json
import math
import pathlib
import re
import sys

# REQUIREMENT
CLOCK_PERIOD_PS = 1739.0
CLOCK_UNCERTAINTY_PS = 40.0
# write_sdc keeps four to six decimals of a time.
TOLERANCE_PS = 0.001

RESET_FIGURES = ["reset_setup_slack_ps_WC", "reset_hold_slack_ps_WC", "reset_setup_slack_ps_BC",
                 "reset_hold_slack_ps_BC"]
FIGURES = ["cells", "macros", "hold_buffers", "unrouted_nets", "setup_slack_ps_WC",
           "hold_slack_ps_WC", "setup_slack_ps_BC", "hold_slack_ps_BC", "untimed_endpoints"] + RESET_FIGURES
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

# SDC COMMANDS
# Clocks and port delays are checked one by one, and the surroundings of the
# ports are not checked. Every other command in force at the figures, an
# exception among them, must be one of the constraints as read at the start
# of the layout.
CLOCK_COMMANDS = {"create_clock", "set_clock_uncertainty", "set_propagated_clock", "set_clock_latency"}
DELAY_COMMANDS = {"set_input_delay": "input", "set_output_delay": "output"}
ENVIRONMENT = {"current_design", "set_load", "set_driving_cell", "set_input_transition"}


def hold_inserted(logs):
    """Hold buffers that the flow's metrics give as inserted, over its repairs."""
    total = 0
    for stage, prefix in HOLD_STAGES.items():
        metrics = json.loads((logs / f"{stage}.json").read_text())
        total += int(metrics.get(f"{prefix}__design__instance__count__hold_buffer", 0))
    return total


def tcl_words(line):
    """Words of one Tcl command, with bracketed and braced words kept whole."""
    words = []
    word = ""
    depth = 0
    for char in line:
        if char in "[{":
            depth += 1
        elif char in "]}":
            depth -= 1
        if char.isspace() and depth == 0:
            if word:
                words.append(word)
            word = ""
        else:
            word += char
    if word:
        words.append(word)
    return words


def object_refs(word):
    """(getter, name) pairs of a word such as [get_ports {a b}], or of a [list] of such words."""
    if word.startswith("[list ") and word.endswith("]"):
        return [ref for part in tcl_words(word[6:-1]) for ref in object_refs(part)]
    match = re.fullmatch(r"\[(get_\w+) (?:\{(.*)\}|(\S+))\]", word)
    if not match:
        raise ValueError(f"'{word}' is not a list of objects")
    return [(match.group(1), name) for name in (match.group(2) or match.group(3)).split()]


def object_names(word, getter):
    refs = object_refs(word)
    if any(kind != getter for kind, name in refs):
        raise ValueError(f"'{word[:200]}' is not a {getter} list")
    return [name for kind, name in refs]


def command_form(words):
    """A command as its words with each list of objects taken out as a set."""
    form = tuple("[]" if word.startswith("[") else word for word in words)
    return form, [set(object_refs(word)) for word in words if word.startswith("[")]


def read_sdc(path):
    """The commands of a file of write_sdc as (text, words), continued lines joined."""
    commands = []
    for line in path.read_text().replace("\\\n", " ").splitlines():
        line = " ".join(line.split())
        if line and not line.startswith("#"):
            commands.append((line, tcl_words(line)))
    return commands


def read_ports(def_path):
    """Signal ports of the routed design by name, as input, output or inout."""
    text = def_path.read_text()
    section = re.search(r"^PINS (\d+) ;\n(.*?)^END PINS", text, re.S | re.M)
    if not section:
        raise ValueError(f"{def_path}: no PINS section")
    entries = re.findall(r"^ *- (\S+) .*?\+ DIRECTION (\w+) .*?\+ USE (\w+)", section.group(2), re.M)
    if len(entries) != int(section.group(1)):
        raise ValueError(f"{def_path}: read {len(entries)} of {section.group(1)} pins")
    return {name: direction.lower() for name, direction, use in entries if use == "SIGNAL"}


def port_delays(commands, source):
    """Port delays as (direction, port, bound, edge) -> [(clock, referenced, value)]."""
    delays = {}
    for line, words in commands:
        if words[0] not in DELAY_COMMANDS:
            continue
        clock = None
        referenced = False
        bounds = ["min", "max"]
        edges = ["rise", "fall"]
        index = 2
        while index < len(words) - 1:
            option = words[index]
            if option == "-clock":
                clock = object_names(words[index + 1], "get_clocks")[0]
                index += 1
            elif option == "-reference_pin":
                referenced = True
                index += 1
            elif option in ("-min", "-max"):
                bounds = [option[1:]]
            elif option in ("-rise", "-fall"):
                edges = [option[1:]]
            elif option != "-add_delay":
                raise ValueError(f"{source}: cannot read '{line[:200]}'")
            index += 1
        if clock is None:
            raise ValueError(f"{source}: a port delay without a clock, '{line[:200]}'")
        for port in object_names(words[-1], "get_ports"):
            for bound in bounds:
                for edge in edges:
                    delays.setdefault((DELAY_COMMANDS[words[0]], port, bound, edge), []).append(
                        (clock, referenced, float(words[1])))
    return delays


def check_clocks(commands, insertion_max):
    """Checks the clocks in force at the figures and returns them by name."""
    clocks = {}
    uncertain = set()
    propagated = set()
    latency = {}
    for line, words in commands:
        if words[0] == "create_clock":
            options = dict(zip(words[1::2], words[2::2]))
            name = options.get("-name")
            period = float(options.get("-period", "nan"))
            if period != CLOCK_PERIOD_PS:
                raise ValueError(f"clock {name} has a period of {period} ps, not {CLOCK_PERIOD_PS:.0f}")
            if "-waveform" in options:
                edges = [float(edge) for edge in options["-waveform"].strip("{}").split()]
                if edges != [0.0, period / 2]:
                    raise ValueError(f"clock {name} has the waveform {options['-waveform']}")
            sources = object_names(words[-1], "get_ports") if words[-1].startswith("[") else []
            clocks[name] = {"virtual": not sources, "sources": sources}
        elif words[0] == "set_clock_uncertainty":
            values = [float(word) for word in words[1:] if re.fullmatch(r"[-0-9.]+", word)]
            if len(values) != 1 or abs(values[0] - CLOCK_UNCERTAINTY_PS) > TOLERANCE_PS:
                raise ValueError(f"an uncertainty other than {CLOCK_UNCERTAINTY_PS:.0f} ps, '{line}'")
            if "-from" not in words and "-to" not in words:
                name = words[-1]
                if name.startswith("["):
                    name = object_names(name, "get_clocks")[0]
                checks = [word[1:] for word in words if word in ("-setup", "-hold")] or ["setup", "hold"]
                uncertain.update((name, check) for check in checks)
        elif words[0] == "set_propagated_clock":
            propagated.update(object_names(words[-1], "get_clocks"))
        elif words[0] == "set_clock_latency":
            if words[1:2] != ["-source"] or len(words) != 4:
                raise ValueError(f"a clock latency other than one source latency, '{line}'")
            for name in object_names(words[-1], "get_clocks"):
                latency[name] = float(words[2])
    if not any(not clock["virtual"] for clock in clocks.values()):
        raise ValueError("no clock on a port")
    for name, clock in clocks.items():
        missing = [check for check in ("setup", "hold") if (name, check) not in uncertain]
        if missing:
            raise ValueError(f"clock {name} has no {' or '.join(missing)} uncertainty")
        if not clock["virtual"] and name not in propagated:
            raise ValueError(f"clock {name} is not propagated")
        if name in latency and not clock["virtual"]:
            raise ValueError(f"clock {name} has a source latency, though its tree is built")
        if clock["virtual"] and name not in latency:
            raise ValueError(f"virtual clock {name} has no source latency")
        if clock["virtual"] and abs(latency[name] - insertion_max) > TOLERANCE_PS:
            raise ValueError(f"virtual clock {name} has a source latency of {latency[name]} ps, "
                             f"not the insertion of {insertion_max} ps")
    return clocks


def check_delay(key, entries, given, clocks, spread):
    """Checks the delays in force on one port, bound and edge against the one
    that the constraints as read gave."""
    kind, port, bound, _ = key
    if len(given) != 1:
        raise ValueError(f"{port}: {len(given)} {bound} {kind} delays in the constraints as read")
    read_clock, _, read_value = given[0]
    for clock, referenced, value in entries:
        if clock not in clocks:
            raise ValueError(f"{port}: {bound} {kind} delay on an unknown clock {clock}")
        virtual = clocks[clock]["virtual"]
        if kind == "input" and virtual:
            raise ValueError(f"{port}: {bound} {kind} delay on the virtual clock {clock}, "
                             f"not from a clock pin of the tree")
        if (kind == "output" or not referenced) and clock != read_clock:
            raise ValueError(f"{port}: {bound} {kind} delay on clock {clock}, "
                             f"where the constraints give {read_clock}")
        expected = read_value + (spread if kind == "output" and bound == "min" and virtual else 0)
        if abs(value - expected) > TOLERANCE_PS:
            raise ValueError(f"{port}: {bound} {kind} delay of {value} ps, not {expected} ps")


def check_constraints(results, ports, insertion_max, insertion_min):
    """Checks the constraints that the figures were timed with against those
    read at the start of the layout, and returns the ports whose paths the
    constraints cut."""
    figures_path = results / "6_figures.sdc"
    figures = read_sdc(figures_path)
    as_read = read_sdc(results / "1_synth.sdc")
    clocks = check_clocks(figures, insertion_max)

    # Exceptions
    # A command may name fewer objects than the one it comes from, as lifting
    # the reset's false path takes i_rst_n off a list that it shares.
    read_forms = [command_form(words) for line, words in as_read]
    cut_ports = set()
    for line, words in figures:
        if words[0] in CLOCK_COMMANDS | set(DELAY_COMMANDS) | ENVIRONMENT:
            continue
        form, objects = command_form(words)
        if not any(form == read_form and all(mine <= theirs for mine, theirs in zip(objects, read_objects))
                   for read_form, read_objects in read_forms):
            raise ValueError(f"'{line[:200]}' is not among the constraints as read")
        if form == ("set_false_path", "-from", "[]"):
            cut_ports.update(name for kind, name in object_refs(words[2]) if kind == "get_ports")

    # Port delays
    # Every input is timed from a clock pin of the tree, either on the clock
    # that the constraints gave it or through a reference pin. Every output
    # stays on the clock that the constraints gave it. The min delay of an
    # output on a virtual clock is raised by the spread of the insertion, and
    # every other delay keeps its value.
    delays = port_delays(figures, figures_path)
    read_delays = port_delays(as_read, results / "1_synth.sdc")
    clock_ports = {port for clock in clocks.values() for port in clock["sources"]}
    missing = []
    for port, direction in sorted(ports.items()):
        if port in clock_ports:
            continue
        for kind in (["input", "output"] if direction == "inout" else [direction]):
            for bound in ("min", "max"):
                edges = [edge for edge in ("rise", "fall") if (kind, port, bound, edge) not in delays]
                if edges:
                    edge_note = f" ({edges[0]})" if len(edges) == 1 else ""
                    missing.append(f"{port} {bound} {kind} delay{edge_note}")
                for edge in ("rise", "fall"):
                    key = (kind, port, bound, edge)
                    if key in delays:
                        check_delay(key, delays[key], read_delays.get(key, []), clocks,
                                    insertion_max - insertion_min)
    if missing:
        raise ValueError(f"{len(missing)} port delays missing: {', '.join(missing[:4])}")
    return cut_ports


def check_untimed(reports, count, cut_ports):
    """Fails on an endpoint with no timed path that no constant or exception explains."""
    lines = (reports / "6_untimed.rpt").read_text().splitlines()
    if len(lines) != count:
        raise ValueError(f"6_untimed.rpt lists {len(lines)} endpoints, the figures {count:.0f}")
    untimed = []
    for line in lines:
        words = line.split()
        if len(words) < 2 or words[1] not in ("tie", "from"):
            raise ValueError(f"6_untimed.rpt: cannot parse '{line}'")
        # A tie cell holds its value, so nothing along it can be late or early.
        if words[1] == "tie":
            continue
        if not words[2:] or not set(words[2:]) <= cut_ports:
            untimed.append(f"{words[0]} from {' '.join(words[2:5]) or 'nothing'}")
    if untimed:
        raise ValueError(f"{len(untimed)} endpoints without a timed path: {'; '.join(untimed[:3])}")


def check_order(folder, files, chain):
    """Fails on figures that are not those of the last run in the folder."""
    start = float((folder / "start.txt").read_text())
    for path in files + chain:
        if path.stat().st_mtime < start:
            raise ValueError(f"{path.name} is older than the run that began at {start:.0f}")
    for earlier, later in zip(chain, chain[1:]):
        if later.stat().st_mtime < earlier.stat().st_mtime:
            raise ValueError(f"{later.name} is older than {earlier.name}")


def read_block(folder):
    top = "skr_" + folder.name
    reports = folder / "flow" / "reports" / "asap7" / top / "base"
    logs = folder / "flow" / "logs" / "asap7" / top / "base"
    results = folder / "flow" / "results" / "asap7" / top / "base"
    values = {}

    figures_path = reports / "6_figures.rpt"
    for number, line in enumerate(figures_path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in FIGURES or words[0] in values:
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

    missing = [name for name in dict.fromkeys(FIGURES + COLUMNS) if name not in values]
    if missing:
        raise ValueError(f"{top}: no figure for {' '.join(missing)}")
    # Nothing timed gives an infinite slack.
    for name in COLUMNS:
        if not math.isfinite(values[name]) or abs(values[name]) >= 1e29:
            raise ValueError(f"{top}: {name} is {values[name]}, so nothing was timed there")

    # Every file read is of this run, and the figures come after the routed design.
    check_order(folder,
                [logs / "5_2_route.json", reports / "5_route_drc.rpt", logs / "6_report.json",
                 results / "1_synth.sdc", reports / "6_port_latency.rpt", reports / "6_untimed.rpt"],
                [results / "5_route.odb", results / "6_final.odb", results / "6_final.def",
                 results / "6_final.spef", results / "6_figures.sdc", figures_path, folder / "seconds.txt"])
    ports = read_ports(results / "6_final.def")
    cut_ports = check_constraints(results, ports, values["insertion_max_ps"], values["insertion_min_ps"])
    check_untimed(reports, values["untimed_endpoints"], cut_ports)
    return top, values


def route_note(folder):
    route = folder / "flow" / "logs" / "asap7" / ("skr_" + folder.name) / "base" / "5_2_route.json"
    try:
        count = json.loads(route.read_text())["detailedroute__route__drc_errors"]
    except (OSError, KeyError, ValueError):
        return ""
    return f" (the router left {count} violations)"


def main():
    if len(sys.argv) < 2:
        print("pnr_figures.py: no layout folder given")
        return 1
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
