#!/usr/bin/env python3
"""Read the reports of make pnr, print the sign-off table and fail on any miss.

A report, section or figure that is missing fails the check, as does a step
that did not run. Blocks come in three kinds: units laid out alone, whose
routed netlists must be proved, timing layouts (the whole instance), whose
netlists are never counted as proved, and glue proved on its synthesis
netlist only.
"""
import argparse
import hashlib
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STEPS = {
    "unit": ("synth", "layout", "equivalence"),
    "timing": ("synth", "layout"),
    "glue": ("synth", "synth-equivalence"),
}
TIME_COLUMNS = ("synth", "layout", "equivalence")
# The specification's clock of 400 MHz, for every clock of the layout
CLOCK_PERIOD_PS = 2500.0
# Constraints that would take a real path out of timing or relax it
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups")
SDC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "syn", "cmr_top.sdc")


class Check:
    def __init__(self):
        self.misses = []

    def miss(self, top, text):
        self.misses.append(f"{top}: {text}")


def read_text(path, check, top):
    if not os.path.isfile(path):
        check.miss(top, f"missing report {path}")
        return None
    with open(path, errors="replace") as handle:
        return handle.read()


def read_signoff(text, check, top):
    figures = {"slack": {}, "failing": {}, "tns": {}, "unrouted_names": [], "untimed": []}
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        try:
            if key == "slack":
                value = None if words[3] == "none" else float(words[3])
                figures["slack"][(words[1], words[2])] = value
            elif key == "failing_ends":
                figures["failing"][(words[1], words[2])] = int(words[3])
            elif key == "tns":
                figures["tns"][(words[1], words[2])] = float(words[3])
            elif key in ("cell_area", "macro_area", "core_area", "utilization"):
                figures[key] = float(words[1])
            elif key == "unrouted_net":
                figures["unrouted_names"].append(words[1])
            elif key == "untimed_port":
                figures["untimed"].append(" ".join(words[1:3]))
            elif key == "unused_port":
                figures.setdefault("unused", []).append(words[1])
            elif key == "constant_port":
                figures.setdefault("constant", []).append(words[1])
            elif key == "design":
                figures[key] = words[1]
            elif key in ("cells", "physical_cells", "macros", "routed_nets", "unrouted_nets",
                         "wiring_faults", "untimed_ports", "slew_violations", "cap_violations",
                         "fanout_violations"):
                figures[key] = int(words[1])
            else:
                raise ValueError("unknown line")
        except (IndexError, ValueError) as error:
            check.miss(top, f"signoff.rpt line {number} not understood ({error}): {line}")
    return figures


def read_drc(path, check, top):
    """Count the violations of a DRC report; an empty report has none."""
    text = read_text(path, check, top)
    if text is None:
        return None
    count = sum(1 for line in text.splitlines() if line.startswith("violation type"))
    if count == 0 and text.strip():
        check.miss(top, f"DRC report {path} not understood")
        return None
    return count


def read_times(path, check, top, steps):
    times = {}
    text = read_text(path, check, top)
    if text is None:
        return times
    for line in text.splitlines():
        words = line.split()
        if len(words) != 3:
            check.miss(top, f"times line not understood: {line}")
            continue
        times[words[0]] = (int(words[1]), int(words[2]))
    for step in steps:
        if step not in times:
            check.miss(top, f"step {step} did not run")
        elif times[step][1] != 0:
            check.miss(top, f"step {step} exited with {times[step][1]}")
    return times


def sha256(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def same_file(first, second, check, top, what):
    """A copy that a later step read must still match the file it was made from."""
    for path in (first, second):
        if not os.path.isfile(path):
            check.miss(top, f"{what}: missing {path}")
            return False
    if sha256(first) != sha256(second):
        check.miss(top, f"{what}: {first} differs from {second}")
        return False
    return True


def count(proof, key):
    try:
        return int(proof.get(key, ""))
    except ValueError:
        return None


def read_equivalence(folder, netlist, reference, check, top):
    """The proof of one netlist: only exit 0 on this very netlist, against the
    reference of its own synthesis, with a report that compared every point,
    counts."""
    proof = {"verdict": "not run", "proved": False}
    text = read_text(os.path.join(folder, "result"), check, top)
    if text is None:
        return proof
    for line in text.splitlines():
        words = line.split(maxsplit=1)
        if words:
            proof[words[0]] = words[1] if len(words) > 1 else ""
    figures = (f"exit {proof.get('exit', '?')}, {proof.get('wall_s', '?')} s of "
               f"{proof.get('budget_s', '?')} s, {proof.get('points_compared', '?')} of "
               f"{proof.get('points_comparable', '?')} compare points compared")
    proof["figures"] = figures
    if proof.get("verdict") != "equivalent" or proof.get("exit") != "0":
        check.miss(top, f"equivalence not proved: {proof.get('verdict', 'no verdict')} ({figures})")
        return proof
    # Exit 0 alone is no proof: the report must be there and agree, and a
    # point left uncompared or no output compared leaves the proof short
    proved = True
    if proof.get("report_verdict", "").lower() != "equivalent" or proof.get("report_end") != "pass":
        check.miss(top, f"the checker's report does not confirm the proof: verdict "
                   f"{proof.get('report_verdict', 'missing')}, end {proof.get('report_end', 'missing')}")
        proved = False
    compared, comparable = count(proof, "points_compared"), count(proof, "points_comparable")
    if compared is None or comparable is None or compared != comparable or compared == 0:
        check.miss(top, f"proof compared {proof.get('points_compared', 'no')} of "
                   f"{proof.get('points_comparable', 'no')} compare points")
        proved = False
    outputs = count(proof, "outputs_compared")
    if outputs is None or outputs == 0:
        check.miss(top, f"proof compared {proof.get('outputs_compared', 'no')} outputs")
        proved = False
    hashed = proof.get("netlist", "").split()
    if not os.path.isfile(netlist):
        check.miss(top, f"netlist {netlist} is gone, so its proof cannot be matched")
        proved = False
    elif not hashed or hashed[0] != sha256(netlist):
        check.miss(top, f"the proof is of another netlist than {netlist}")
        proved = False
    # The checker's own inputs: this netlist, and the reference of the
    # synthesis that the netlist came from
    inputs = os.path.join(folder, "in")
    if not same_file(os.path.join(inputs, "net.v"), netlist, check, top, "proof input"):
        proved = False
    if not same_file(os.path.join(inputs, "ref.v"), reference, check, top, "proof reference"):
        proved = False
    proof["proved"] = proved
    return proof


def netlist_ports(path):
    """Bits of the top's ports in a flat netlist, by direction."""
    ports = {"input": [], "output": [], "inout": []}
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(.+?);")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = declaration.match(line)
            if not match:
                continue
            direction, high, low, names = match.groups()
            for name in names.replace(",", " ").split():
                if high is None:
                    ports[direction].append(name)
                else:
                    step = 1 if int(high) >= int(low) else -1
                    ports[direction] += [f"{name}[{bit}]" for bit in
                                         range(int(low), int(high) + step, step)]
    return ports


def read_constraints(results, check, top):
    """Constraints that the final timing ran on: every clock at the
    specification's period, the port clock propagated, no exception, and a
    minimum and a maximum delay on every port. The layout must also have
    started from the project's own SDC."""
    same_file(os.path.join(results, "1_2_yosys.sdc"), SDC, check, top, "layout constraints")
    text = read_text(os.path.join(results, "6_final.sdc"), check, top)
    netlist = os.path.join(results, "6_final.v")
    if text is None or not os.path.isfile(netlist):
        return
    clocks = {}
    clock_ports = set()
    real_clocks = set()
    propagated = set()
    delays = {"set_input_delay": {}, "set_output_delay": {}}
    for line in text.splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] in EXCEPTIONS:
            check.miss(top, f"timing exception in the layout: {line.strip()}")
        elif words[0] == "create_clock":
            name = re.search(r"-name\s+(\S+)", line)
            period = re.search(r"-period\s+(\S+)", line)
            if not name or not period:
                check.miss(top, f"clock not understood: {line.strip()}")
                continue
            clocks[name.group(1)] = float(period.group(1))
            sources = " ".join(re.findall(r"get_ports\s+\{([^}]*)\}", line)).split()
            clock_ports.update(sources)
            if sources:
                real_clocks.add(name.group(1))
        elif words[0] == "set_propagated_clock":
            for names in re.findall(r"get_clocks\s+\{([^}]*)\}", line):
                propagated.update(names.split())
        elif words[0] in delays:
            kinds = [kind for kind in ("min", "max") if f"-{kind}" in words] or ["min", "max"]
            for names in re.findall(r"get_ports\s+\{([^}]*)\}", line):
                for port in names.split():
                    delays[words[0]].setdefault(port, set()).update(kinds)
    if not clocks:
        check.miss(top, "the layout's constraints have no clock")
    for name, period in sorted(clocks.items()):
        if abs(period - CLOCK_PERIOD_PS) > 0.001:
            check.miss(top, f"clock {name} has a period of {period:g} ps, not {CLOCK_PERIOD_PS:g} ps")
    for name in sorted(real_clocks - propagated):
        check.miss(top, f"clock {name} is not propagated in the final timing")
    ports = netlist_ports(netlist)
    for direction, command in (("input", "set_input_delay"), ("output", "set_output_delay")):
        for port in ports[direction]:
            if port in clock_ports:
                continue
            given = delays[command].get(port, set())
            for kind in ("min", "max"):
                if kind not in given:
                    check.miss(top, f"{direction} {port} has no {kind}imum delay")
    if ports["inout"]:
        check.miss(top, "inout ports are not timed: " + ", ".join(ports["inout"][:10]))


def unproved(proof):
    if "figures" in proof:
        return f"{proof['verdict']} ({proof['figures']})"
    return proof["verdict"]


def read_gate_tests(build, check):
    """Gate-level test logs, as the test runner wrote them. A log that the
    runner cut off, that holds a message of a failed check or an error of the
    simulator, or that is older than the netlist, fails."""
    results = []
    folder = os.path.join(build, "tests")
    # The simulator's messages come from the tool settings, as for the runner
    messages = [os.environ.get(name) for name in ("CMR_SIM_CHECK", "CMR_SIM_ERROR")]
    if not all(messages):
        check.miss("gate", "the simulator's messages (CMR_SIM_CHECK, CMR_SIM_ERROR) are not set, "
                   "so a failed check in a log cannot be seen")
    messages = [re.compile(pattern, re.MULTILINE) for pattern in messages if pattern]
    netlist = os.path.join(build, "synth", "cmr_top", "cmr_top.v")
    newest = max((os.path.getmtime(path) for path in
                  (netlist, os.path.join(build, "gate", "netlist.f")) if os.path.isfile(path)),
                 default=None)
    if newest is None:
        check.miss("gate", f"no netlist {netlist} for the gate-level tests")
    for suite in ("netlist_top", "netlist_reset"):
        logs = os.path.join(folder, suite, "event")
        names = sorted(n for n in os.listdir(logs) if n.endswith(".log") and n != "gen.log") \
            if os.path.isdir(logs) else []
        if not names:
            check.miss("gate", f"no gate-level test log in {logs}")
            continue
        for name in names:
            with open(os.path.join(logs, name), errors="replace") as handle:
                text = handle.read()
            passed = "TEST PASSED" in text and "TEST FAILED" not in text \
                and "TIME-OUT" not in text and not any(m.search(text) for m in messages)
            results.append((f"{suite}/{name[:-4]}", "passed" if passed else "FAILED"))
            if not passed:
                check.miss("gate", f"gate-level test {suite}/{name[:-4]} failed")
            if newest is not None and os.path.getmtime(os.path.join(logs, name)) < newest:
                check.miss("gate", f"gate-level test {suite}/{name[:-4]} is older than the netlist")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--top", action="append", default=[],
                        help="a block laid out alone, whose routed netlist must be proved")
    parser.add_argument("--timing-top", action="append", default=[],
                        help="a timing layout, whose routed netlist is not counted as proved")
    parser.add_argument("--glue", action="append", default=[],
                        help="glue proved on its synthesis netlist, not laid out alone")
    parser.add_argument("--gate", action="store_true", help="also read the gate-level tests")
    parser.add_argument("--json", default=None, help="write the figures here")
    args = parser.parse_args()

    check = Check()
    if not args.top:
        check.miss("check", "no block is signed off for equivalence")
    blocks = [(top, "timing") for top in args.timing_top] + [(top, "unit") for top in args.top]
    rows = []
    for top, kind in blocks:
        reports = os.path.join(args.build, "layout", "reports", "asap7", top, "base")
        results = os.path.join(args.build, "layout", "results", "asap7", top, "base")
        times = read_times(os.path.join(args.build, f"{top}.times"), check, top, STEPS[kind])
        if kind == "unit":
            proof = read_equivalence(os.path.join(args.build, "eq", top),
                                     os.path.join(results, "6_final.v"),
                                     os.path.join(args.build, "synth", top, "ref.v"), check, top)
            eq = "proved" if proof["proved"] else unproved(proof)
        else:
            proof = {}
            eq = "not proved (timing layout)"
        text = read_text(os.path.join(reports, "signoff.rpt"), check, top)
        figures = read_signoff(text, check, top) if text is not None else {}
        route_drc = read_drc(os.path.join(reports, "5_route_drc.rpt"), check, top)
        final_drc = read_drc(os.path.join(reports, "signoff_drc.rpt"), check, top)
        drc = None if route_drc is None or final_drc is None else max(route_drc, final_drc)
        gds = os.path.join(results, "6_final.gds")
        if not os.path.isfile(gds) or os.path.getsize(gds) == 0:
            check.miss(top, f"no GDS {gds}")
        # The layout must be of this block's own synthesis netlist, and its
        # report of this block
        same_file(os.path.join(results, "1_2_yosys.v"),
                  os.path.join(args.build, "synth", top, f"{top}.v"), check, top, "layout netlist")
        if text is not None and figures.get("design") != top:
            check.miss(top, f"signoff.rpt is of design {figures.get('design', 'none')}")
        read_constraints(results, check, top)

        # Sign-off rules
        for corner in CORNERS:
            for path_check in CHECKS:
                slack = figures.get("slack", {}).get((corner, path_check), "missing")
                if slack == "missing":
                    check.miss(top, f"no {path_check} slack at {corner}")
                    continue
                if slack is None:
                    check.miss(top, f"no timed {path_check} path at {corner}")
                    continue
                # The failing count is taken at -0.0001 ps, so it also catches a
                # slack that rounds to zero in the report.
                failing = figures["failing"].get((corner, path_check))
                if failing is None:
                    check.miss(top, f"no failing {path_check} count at {corner}")
                elif slack < 0 or failing > 0:
                    check.miss(top, f"{path_check} slack {slack:.3f} ps at {corner}, {failing} ends")
        for key in ("cell_area", "macro_area", "core_area", "utilization", "cells", "macros", "routed_nets", "unrouted_nets",
                    "wiring_faults", "untimed_ports", "slew_violations", "cap_violations", "fanout_violations"):
            if key not in figures:
                check.miss(top, f"signoff.rpt gives no {key}")
        if figures.get("unrouted_nets", 0) != 0:
            check.miss(top, f"{figures['unrouted_nets']} nets unrouted, for example "
                       + ", ".join(figures["unrouted_names"][:5]))
        if figures.get("routed_nets") == 0:
            check.miss(top, "no routed net")
        # A net with a wire can still be open
        if figures.get("wiring_faults", 0) != 0:
            check.miss(top, f"{figures['wiring_faults']} opens or other faults of wiring")
        if figures.get("untimed_ports", 0) != 0:
            check.miss(top, "ports without a delay: " + ", ".join(figures["untimed"][:10]))
        for key in ("slew_violations", "cap_violations", "fanout_violations"):
            if figures.get(key, 0) != 0:
                check.miss(top, f"{figures[key]} {key.replace('_', ' ')}")
        if drc is None:
            check.miss(top, "no router DRC count")
        elif drc != 0:
            check.miss(top, f"DRC violations: {route_drc} after routing, {final_drc} in the "
                       "final layout")

        rows.append({
            "top": top,
            "kind": kind,
            "slack": {f"{c} {k}": figures.get("slack", {}).get((c, k))
                      for c in CORNERS for k in CHECKS},
            "failing": {f"{c} {k}": figures.get("failing", {}).get((c, k))
                        for c in CORNERS for k in CHECKS},
            "area": (figures["cell_area"] + figures["macro_area"]
                     if "cell_area" in figures and "macro_area" in figures else None),
            "macros": figures.get("macros"),
            "unused_ports": figures.get("unused", []),
            "constant_ports": figures.get("constant", []),
            "utilization": figures.get("utilization"),
            "cells": figures.get("cells"),
            "drc": drc,
            "unrouted": figures.get("unrouted_nets"),
            "equivalence": eq,
            "claim": proof.get("claim"),
            "times": {step: value[0] for step, value in times.items()},
        })

    # Glue between the units of a block, proved on its synthesis netlist with
    # the units as boxes. It is laid out only within the instance.
    # Its folders and step record are named <top>_glue, apart from a layout of
    # the same top.
    for top in args.glue:
        name = f"{top}_glue"
        times = read_times(os.path.join(args.build, f"{name}.times"), check, top, STEPS["glue"])
        proof = read_equivalence(os.path.join(args.build, "eq-synth", name),
                                 os.path.join(args.build, "synth", name, f"{top}.v"),
                                 os.path.join(args.build, "synth", name, "ref.v"), check, top)
        eq = "proved (synthesis netlist)" if proof["proved"] else unproved(proof)
        if "synth-equivalence" in times:
            times["equivalence"] = times.pop("synth-equivalence")
        rows.append({
            "top": f"{top} glue", "kind": "glue", "slack": {f"{c} {k}": None for c in CORNERS for k in CHECKS},
            "failing": {}, "area": None, "macros": None, "unused_ports": [], "constant_ports": [],
            "utilization": None, "cells": None, "drc": None, "unrouted": None, "equivalence": eq,
            "claim": proof.get("claim"), "times": {step: value[0] for step, value in times.items()},
        })

    # A block that ran in this build but is not read here would go unchecked
    checked = {top for top, _ in blocks} | {f"{top}_glue" for top in args.glue}
    ran = sorted(name[:-6] for name in os.listdir(args.build) if name.endswith(".times")) \
        if os.path.isdir(args.build) else []
    for name in ran:
        if name not in checked:
            check.miss(name, "ran in this build but is not checked")

    gate = read_gate_tests(args.build, check) if args.gate else []

    # Table
    def fmt(value, spec="{:.1f}"):
        return "-" if value is None else spec.format(value)

    header = ("Top", "WC setup", "WC hold", "BC setup", "BC hold", "Area um2", "Util %",
              "Cells", "Macros", "DRC", "Unrouted", "Equivalence", "Wall s (synth/layout/eq)")
    lines = [header]
    for row in rows:
        slack = row["slack"]
        lines.append((
            row["top"], fmt(slack["WC setup"]), fmt(slack["WC hold"]), fmt(slack["BC setup"]),
            fmt(slack["BC hold"]), fmt(row["area"], "{:,.0f}"), fmt(row["utilization"]),
            fmt(row["cells"], "{:,}"), fmt(row["macros"], "{}"), fmt(row["drc"], "{}"), fmt(row["unrouted"], "{}"),
            row["equivalence"],
            "/".join(str(row["times"].get(step, "-")) for step in TIME_COLUMNS),
        ))
    widths = [max(len(str(line[i])) for line in lines) for i in range(len(header))]
    for line in lines:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)))
    print("Slacks in ps at the worst endpoint of each corner and check. Area holds cells and")
    print("macros, without fill and tap cells.")
    for row in rows:
        if row["unused_ports"]:
            print(f"{row['top']}: ports that nothing reads, so untimed: "
                  + ", ".join(row["unused_ports"]))
        if row["constant_ports"]:
            print(f"{row['top']}: outputs tied to a constant, so untimed: "
                  + ", ".join(row["constant_ports"]))
    for row in rows:
        if row["kind"] == "timing":
            print(f"{row['top']}: timing layout of the paths between units. Its routed netlist is "
                  "NOT proved equal to the RTL, and the equivalence sign-off is unit by unit.")
        elif row["kind"] == "glue":
            print(f"{row['top']}: glue with its units as boxes, proved on the synthesis netlist "
                  "and laid out only within the instance.")
    claims = sorted({row["claim"] for row in rows if row.get("claim")})
    for claim in claims:
        print(f"proof claim: {claim}")
    for name, result in gate:
        print(f"gate-level test {name}: {result}")

    if args.json:
        with open(args.json, "w") as handle:
            json.dump({"rows": rows, "gate": gate, "misses": check.misses}, handle, indent=1)

    if check.misses:
        print(f"\n{len(check.misses)} misses:")
        for text in check.misses:
            print(f"  {text}")
        return 1
    print("\nall sign-off checks met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
