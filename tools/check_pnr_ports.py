# Port delay reader
import os
import re
import sys

port_report, query_log = sys.argv[1:3]
problems = []


def check(name, value, test, meaning):
    status = "ok" if test(value) else "FAIL"
    print(f"pnr: {name} = {value} ({meaning}) {status}")
    if status != "ok":
        problems.append(f"{name} = {value}, expected {meaning}")


# Name ports as buses with index ranges
def port_names(names):
    buses = {}
    for name in names:
        match = re.fullmatch(r"(.*)\[([0-9]+)\]", name)
        base, index = (match.group(1), int(match.group(2))) if match else (name, None)
        buses.setdefault(base, set())
        if index is not None:
            buses[base].add(index)
    parts = []
    for base in sorted(buses):
        indices = sorted(buses[base])
        if not indices:
            parts.append(base)
            continue
        ranges = []
        start = previous = indices[0]
        for index in indices[1:] + [None]:
            if index is not None and index == previous + 1:
                previous = index
                continue
            ranges.append(str(start) if start == previous else f"{previous}:{start}")
            start = previous = index
        parts.append(f"{base}[{','.join(reversed(ranges))}]")
    return " ".join(parts)


# Read the port delays, where every line must parse
value = r"(-?[0-9]+\.[0-9]+|none)"
port_scenes = []
reference = None
reference_arrival = {}
port_count = None
inputs = {}
outputs = {}
other_arrivals = []
drives = {}
loads = {}
slews = {}
port_cells = {"input": {}, "output": {}}
setup_count = {}
setup_missing = {"input": [], "output": []}
port_ended = False
if os.path.isfile(port_report):
    for number, line in enumerate(open(port_report), 1):
        text = line.strip()
        if port_ended:
            problems.append(f"{port_report}:{number}: line after port_end '{text}'")
            continue
        match = re.fullmatch(r"port_scenes (.+)", text)
        if match:
            port_scenes = match.group(1).split()
            continue
        match = re.fullmatch(r"port_reference (\S+) (synchronizer|first)", text)
        if match:
            reference = (match.group(1), match.group(2))
            continue
        match = re.fullmatch(r"port_reference_arrival (\S+) (-?[0-9.]+) (-?[0-9.]+)", text)
        if match:
            reference_arrival[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(r"port_count ([0-9]+) ([0-9]+) ([0-9]+) ([0-9]+) ([0-9]+)", text)
        if match:
            port_count = tuple(int(group) for group in match.groups())
            continue
        match = re.fullmatch(rf"port_input (\S+) (\S+) ([01]) {value} {value} {value} {value} (\S+) (\S+)", text)
        if match:
            delays = [None if group == "none" else float(group) for group in match.groups()[3:7]]
            inputs[(match.group(1), match.group(2))] = (match.group(3) == "1", delays, match.groups()[7:9])
            continue
        match = re.fullmatch(rf"port_output (\S+) (\S+) ([01]) {value} (\S+) {value} (\S+)", text)
        if match:
            scene, name, arrived, min_delay, min_reference, max_delay, max_reference = match.groups()
            outputs[(scene, name)] = (
                arrived == "1",
                None if min_delay == "none" else float(min_delay), min_reference,
                None if max_delay == "none" else float(max_delay), max_reference,
            )
            continue
        match = re.fullmatch(r"port_(input|output)_other (\S+) (\S+) (.+)", text)
        if match:
            other_arrivals.append(match.groups())
            continue
        match = re.fullmatch(r"port_drive (\S+) (\S+) (\S+)", text)
        if match:
            drives[match.group(1)] = f"{match.group(2)}/{match.group(3)}"
            continue
        match = re.fullmatch(r"port_drive_line (\S+)", text)
        if match:
            problems.append(f"{port_report}:{number}: driving cell line not read '{match.group(1)}'")
            continue
        match = re.fullmatch(r"port_load (\S+) (-?[0-9]+\.[0-9]+)", text)
        if match:
            loads[match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(r"port_slew (\S+) (-?[0-9]+\.[0-9]+)", text)
        if match:
            slews[match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(r"port_cell (input|output) (\S+) (\S+)", text)
        if match:
            port_cells[match.group(1)][match.group(2)] = match.group(3)
            continue
        match = re.fullmatch(r"port_setup_count (input|output) ([0-9]+)", text)
        if match:
            setup_count[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"port_setup_missing (input|output) (\S+)", text)
        if match:
            setup_missing[match.group(1)].append(match.group(2))
            continue
        if text == "port_end":
            port_ended = True
            continue
        problems.append(f"{port_report}:{number}: unparsed line '{text}'")
    if not port_ended:
        problems.append(f"{port_report} ends before port_end")
else:
    problems.append(f"missing {port_report}")
if not port_ended and os.path.isfile(query_log):
    problems += [f"{query_log}: {line.strip()}" for line in open(query_log)
                 if re.match(r"(\[ERROR|Error)", line)]

# Require the port section of each corner
if os.path.isfile(port_report):
    for corner in ("WC", "BC"):
        if corner not in port_scenes:
            problems.append(f"{port_report} gives no port delays at corner {corner}")
        elif corner not in reference_arrival:
            problems.append(f"{port_report} gives no clock arrival at the reference at corner {corner}")
    if reference is None:
        problems.append(f"{port_report} names no reference register")
    if port_count is None:
        problems.append(f"{port_report} gives no port count")

failures = {}


def port_failure(reason, name):
    failures.setdefault(reason, set()).add(name)


def spread(values):
    return f"{min(values):.3f} to {max(values):.3f} ps" if values else "none"


def same(first, second):
    return first is not None and second is not None and abs(first - second) <= 0.01


if reference is not None:
    chosen = "first register of the reset synchronizer" if reference[1] == "synchronizer" \
        else "register whose name sorts first"
    print(f"pnr: port delay reference = {reference[0]} ({chosen})")
for corner in port_scenes:
    if corner in reference_arrival:
        early, late = reference_arrival[corner]
        print(f"pnr: clock at the reference {corner} = {early:.3f} to {late:.3f} ps (early, late)")
if port_count is not None:
    total, supplies, clocks, input_count, output_count = port_count
    check("ports", total, lambda v: v == supplies + clocks + input_count + output_count,
          f"{supplies} supply, {clocks} clock, {input_count} inputs and {output_count} outputs")

# Require a minimum and a maximum delay from the reference on every input at each corner
untimed_inputs = set()
for corner in port_scenes:
    names = sorted(name for scene, name in inputs if scene == corner)
    minimum, maximum = [], []
    for name in names:
        timed, (min_rise, min_fall, max_rise, max_fall), counted_from = inputs[(corner, name)]
        if not timed:
            untimed_inputs.add(name)
        elif reference is not None:
            for kind, source in zip(("minimum", "maximum"), counted_from):
                if source == "no_path":
                    port_failure(f"inputs with a timed path but none for the {kind} delay", name)
                elif source != reference[0]:
                    source = "the clock port" if source == "clock_port" else source
                    port_failure(f"inputs whose {kind} delay counts from {source}", name)
        if min_rise is None or min_fall is None:
            port_failure("inputs without a minimum delay", name)
        elif not same(min_rise, min_fall):
            port_failure("inputs whose minimum delay differs by edge", name)
        else:
            minimum.append(min_rise)
        if max_rise is None or max_fall is None:
            port_failure("inputs without a maximum delay", name)
        elif not same(max_rise, max_fall):
            port_failure("inputs whose maximum delay differs by edge", name)
        else:
            maximum.append(max_rise)
        for other in port_scenes:
            if other != corner and (other, name) in inputs:
                other_delays = inputs[(other, name)][1]
                if (min_rise is not None and other_delays[0] is not None and not same(min_rise, other_delays[0])) \
                        or (max_rise is not None and other_delays[2] is not None and not same(max_rise, other_delays[2])):
                    port_failure("inputs whose delay from the reference differs by corner, "
                                 "so it counts from another register", name)
    check(f"inputs checked {corner}", len(names), lambda v: v > 0 and (port_count is None or v == port_count[3]),
          "every input but the clock")
    print(f"pnr: input delays {corner} = minimum {spread(minimum)}, maximum {spread(maximum)} from the reference")
    if "rst_n" in names:
        _, (min_rise, _, max_rise, _), _ = inputs[(corner, "rst_n")]
        if min_rise is not None and max_rise is not None:
            print(f"pnr: reset input rst_n {corner} = minimum {min_rise:.3f} ps, maximum {max_rise:.3f} ps "
                  "from the reference")

# Require a minimum and a maximum delay counted from the reference on every output with a
# timed path at each corner
untimed_outputs = set()
for corner in port_scenes:
    names = sorted(name for scene, name in outputs if scene == corner)
    minimum, maximum = [], []
    timed_count = 0
    for name in names:
        arrived, min_delay, min_reference, max_delay, max_reference = outputs[(corner, name)]
        if not arrived and min_delay is None and max_delay is None:
            untimed_outputs.add(name)
            continue
        timed_count += 1
        for kind, delay, counted_from, values in (("minimum", min_delay, min_reference, minimum),
                                                  ("maximum", max_delay, max_reference, maximum)):
            if delay is None:
                port_failure(f"outputs without a {kind} delay", name)
            elif reference is not None and counted_from != reference[0]:
                source = "the clock port" if counted_from == "clock_port" else counted_from
                port_failure(f"outputs whose {kind} delay counts from {source}", name)
            else:
                values.append(delay)
        for other in port_scenes:
            if other != corner and (other, name) in outputs:
                other_delays = outputs[(other, name)]
                if (min_delay is not None and other_delays[1] is not None and not same(min_delay, other_delays[1])) \
                        or (max_delay is not None and other_delays[3] is not None and not same(max_delay, other_delays[3])):
                    port_failure("outputs whose delay differs by corner", name)
    check(f"outputs checked {corner}", len(names), lambda v: v > 0 and (port_count is None or v == port_count[4]),
          "every output")
    print(f"pnr: output delays {corner} = minimum {spread(minimum)}, maximum {spread(maximum)} from the reference, "
          f"{timed_count} outputs with a timed path")

for kind, scene, name, arrival in other_arrivals:
    port_failure(f"{kind}s with an arrival from no clock or another edge ({arrival.split()[0]})", name)

# Require a driving cell on every input and a load on every output
input_names = {name for _, name in inputs}
output_names = {name for _, name in outputs}
for name in sorted(input_names - set(drives)):
    port_failure("inputs without a driving cell", name)
if input_names:
    counts = {}
    for name in input_names & set(drives):
        counts[drives[name]] = counts.get(drives[name], 0) + 1
    print("pnr: input driving cells = " + (", ".join(f"{cell} on {count} inputs"
                                                     for cell, count in sorted(counts.items())) or "none"))
    values = [slews[name] for name in input_names if name in slews]
    print("pnr: input slews at the ports = " + (f"{min(values):.3f} to {max(values):.3f} ps" if values else "none"))
values = []
for name in sorted(output_names):
    if loads.get(name, 0) <= 0:
        port_failure("outputs without a load", name)
    else:
        values.append(loads[name])
if output_names:
    print("pnr: output loads = " + (f"{min(values):.3f} to {max(values):.3f} fF" if values else "none"))

# Count the cells that drive the outputs and that the inputs drive
for kind, names, meaning in (("output", output_names, "cells driving the outputs"),
                             ("input", input_names, "cells driven by the inputs")):
    counts = {}
    for name in names:
        cells = port_cells[kind].get(name)
        if cells is None:
            port_failure(f"{kind}s whose port cells were not read", name)
            continue
        counts[cells] = counts.get(cells, 0) + 1
    if names:
        print(f"pnr: {meaning} = " + ", ".join(f"{cells} {count}" for cells, count in
                                               sorted(counts.items(), key=lambda item: -item[1])))

# Count the ports with delays but no timed path
print(f"pnr: inputs with delays but no timed path = {len(untimed_inputs)}"
      + (f": {port_names(untimed_inputs)}" if untimed_inputs else ""))
print(f"pnr: outputs without an arrival (constant or undriven), whose delays the timer cannot show = "
      f"{len(untimed_outputs)}" + (f": {port_names(untimed_outputs)}" if untimed_outputs else ""))

# Require the same answer of the timer's own constraint check
if os.path.isfile(port_report) and port_ended:
    for kind in ("input", "output"):
        count = setup_count.get(kind, 0)
        names = setup_missing[kind]
        check(f"check_setup {kind}s missing a delay", count, lambda v: v == 0, "none")
        if count != len(names):
            problems.append(f"check_setup counts {count} {kind}s missing a delay but lists {len(names)}")
        for name in names:
            port_failure(f"{kind}s that check_setup finds missing a delay", name)

for reason in sorted(failures):
    problems.append(f"{reason} = {len(failures[reason])}: {port_names(failures[reason])}")

for problem in problems:
    print(f"pnr: {problem}")
print("pnr: port delays " + ("FAILED" if problems else "passed"))
sys.exit(1 if problems else 0)
