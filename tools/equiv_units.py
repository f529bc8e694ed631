#!/usr/bin/env python3
# Equivalence of a hierarchical netlist, unit by unit
#
# Each module of the netlist is proved against its own RTL module, with the units kept
# below it as black boxes on both sides. Boxes are matched by instance name, because the
# netlist and the reference give the variants of a parameterized module different names.

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

parser = argparse.ArgumentParser()
parser.add_argument("top")
parser.add_argument("file_list")
parser.add_argument("synth_dir")
parser.add_argument("netlist")
parser.add_argument("work")
args = parser.parse_args()

file_list = os.path.realpath(args.file_list)
synth_dir = os.path.realpath(args.synth_dir)
netlist = os.path.realpath(args.netlist)
work = os.path.abspath(args.work)
wall = int(os.environ.get("EQCHECK_WALL", "1800"))
threads = os.environ.get("EQCHECK_THREADS", "3")
rule_off = os.environ.get("EQCHECK_CONTROL_RULE_OFF", "").split()
macro_libraries = os.environ.get("SYNTH_MACRO_LIBS", "").split()
libraries = os.environ.get("SYNTH_LIBS", "").split() + macro_libraries
eqcheck = os.environ.get("EQCHECK", "eqcheck")

for path in (file_list, netlist, os.path.join(synth_dir, "stages", "ladder.txt")):
    if not os.path.isfile(path):
        print(f"equiv: {path} is missing")
        sys.exit(1)
if not libraries:
    print("equiv: SYNTH_LIBS is empty")
    sys.exit(1)

instance_pattern = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


# Split the netlist into modules
def read_modules(path):
    modules = {}
    name = None
    lines = []
    for line in open(path):
        match = re.match(r"\s*module\s+(\\\S+|[\w$]+)", line)
        if match and name is None:
            name = match.group(1)
            lines = []
        if name is not None:
            lines.append(line)
        if name is not None and re.match(r"\s*endmodule\b", line):
            modules[name] = lines
            name = None
    return modules


# List the instances of kept modules within one module's text
def instances(lines, names):
    found = []
    for number, line in enumerate(lines):
        match = instance_pattern.match(line)
        if match and match.group(1) in names:
            found.append((number, match.group(1), match.group(2)))
    return found


# Give the RTL module of a netlist variant. Synthesis names a variant with a hash or a
# dollar and a number (escaped by the router), and the router writes a copy of a module that
# it changed as the module's name, an underscore and the instance path, escaped. Test the
# synthesis names first, because a bank variant (cq_store_bank$7) also begins with the name
# of its parent and an underscore.
def rtl_module(name):
    body = name[1:] if name.startswith("\\") else name
    variant = re.fullmatch(r"([A-Za-z_]\w*?)(__[0-9a-f]+)?(\$\w+)?", body)
    if variant and (variant.group(2) or variant.group(3) or body in modules):
        return variant.group(1)
    copied = [m for m in modules if m != name and body.startswith(m.lstrip("\\") + "_")]
    if copied:
        return rtl_module(max(copied, key=len))
    return body


modules = read_modules(netlist)
if args.top not in modules:
    print(f"equiv: {netlist} has no module {args.top}")
    sys.exit(1)
print(f"equiv: {netlist} holds {len(modules)} modules: {' '.join(sorted(modules))}")

if os.path.isdir(work):
    shutil.rmtree(work)
os.makedirs(work)

queue = [(args.top, [])]
parameters_of = {args.top: []}
results = []
failed = False
while queue:
    unit, parameters = queue.pop(0)
    module = rtl_module(unit)
    folder = os.path.join(work, re.sub(r"[^\w]", "_", unit))
    os.makedirs(os.path.join(folder, "in"))
    children = instances(modules[unit], modules)
    boxed = sorted({rtl_module(child) for _, child, _ in children})
    label = unit + "".join(f" {p}" for p in parameters)
    print(f"equiv: unit {label}, {len(children)} kept instances below it")

    # Write the reference with the kept units below as boxes
    command = ["gatesyn", "ref", "--top", module, "--ignore-assertions", "--boxes-by-parameters",
               "-o", "in/ref.v", "--findings", "in/findings.txt"]
    for parameter in parameters:
        command += ["-G", parameter]
    for box in boxed:
        command += ["--blackbox", box]
    for library in macro_libraries:
        command += ["--lib", library]
    command += ["-F", file_list]
    with open(os.path.join(folder, "ref.log"), "w") as log:
        status = subprocess.call(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT)
    findings = os.path.join(folder, "in", "findings.txt")
    if status != 0 or not os.path.isfile(os.path.join(folder, "in", "ref.v")):
        print(f"equiv: unit {unit}: the reference could not be written, log in {folder}/ref.log")
        failed = True
        continue
    stops = [line for line in open(findings) if line.startswith("stop")]
    if stops:
        print("".join(stops), end="")
        print(f"equiv: unit {unit}: the reference was stopped")
        failed = True
        continue
    for line in open(findings):
        if re.match(r"(x|z|undriven|latch|full_case|parallel_case|timing) ", line):
            print(f"eqcheck: finding: {unit}: {line.rstrip()}")

    # Match each kept instance with the box of the same name in the reference
    boxes_path = os.path.join(folder, "in", "ref.v.boxes")
    box_parameters = {}
    box_names = set()
    if os.path.isfile(boxes_path):
        for line in open(boxes_path):
            match = re.match(r"//\s*(\S+):\s*\S+\s*#\((.*)\)\s*$", line)
            if match:
                box_parameters[match.group(1)] = re.findall(r"\.(\w+)\(([^()]*)\)", match.group(2))
            match = re.match(r"\s*module\s+(\S+?)\s*\(", line)
            if match:
                box_names.add(match.group(1))
    reference_boxes = {}
    for line in open(os.path.join(folder, "in", "ref.v")):
        match = instance_pattern.match(line)
        if match and match.group(1) in box_names:
            reference_boxes[match.group(2)] = match.group(1)
    candidate = list(modules[unit])
    for number, child, instance in children:
        box = reference_boxes.get(instance)
        if box is None:
            print(f"equiv: unit {unit}: instance {instance} of {child} has no box in the reference")
            failed = True
            continue
        candidate[number] = candidate[number].replace(child, box, 1)
        child_parameters = [f"{name}={value}" for name, value in box_parameters.get(box, [])]
        if child in parameters_of:
            if parameters_of[child] != child_parameters:
                print(f"equiv: {child} stands for two sets of parameters")
                failed = True
            continue
        parameters_of[child] = child_parameters
        queue.append((child, child_parameters))
    # Give an escaped copy a plain name, as the checker takes for a top
    candidate_top = unit
    if unit.startswith("\\"):
        candidate_top = re.sub(r"\W", "_", unit[1:])
        candidate[0] = candidate[0].replace(unit, candidate_top, 1)
    with open(os.path.join(folder, "in", "net.v"), "w") as handle:
        handle.writelines(candidate)
    shutil.copytree(os.path.join(synth_dir, "stages"), os.path.join(folder, "in", "stages"))

    # Write the job
    inputs = ["in/ref.v", "in/ref.v.boxes"] if os.path.isfile(boxes_path) else ["in/ref.v"]
    candidates = ["in/net.v"] + inputs[1:]
    rule = "off" if unit in rule_off else "on"
    header = "".join(modules[unit]).split(";", 1)[0]
    clocked = re.search(r"[(,]\s*clk\s*[,)]", header) is not None
    job = [
        "input_paths:",
        "  - [" + ", ".join(f"'{p}'" for p in inputs) + "]",
        "  - [" + ", ".join(f"'{p}'" for p in candidates) + "]",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{candidate_top}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libraries) + "]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "controls: plain",
        f"control_rule: {rule}",
    ] + (["clock: ['clk']"] if clocked else []) + [
        "hints: ['in/stages']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"budget_wall_s: {wall}",
        f"threads: {threads}",
    ]
    with open(os.path.join(folder, "job.yaml"), "w") as handle:
        handle.write("\n".join(job) + "\n")

    # Prove, and pass on exit status 0 alone
    print(f"equiv: unit {unit}: proving against {module}, control rule {rule}, at most {wall} s")
    start = time.time()
    with open(os.path.join(folder, "run.log"), "w") as log:
        try:
            status = subprocess.call([eqcheck, "--config", "job.yaml"], cwd=folder, stdout=log,
                                     stderr=subprocess.STDOUT, timeout=wall + 300)
        except subprocess.TimeoutExpired:
            status = 124
            log.write(f"equiv: no answer within {wall + 300} s, the checker was stopped\n")
    seconds = round(time.time() - start)
    verdict = "no verdict in the log"
    for line in open(os.path.join(folder, "run.log")):
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
            break
    print(f"equiv: unit {unit}: exit status {status} after {seconds} s: {verdict}")
    results.append((unit, status, seconds))
    if status != 0:
        print(f"equiv: unit {unit}: FAILED, log in {folder}/run.log")
        failed = True

# Require that every module of the netlist was proved
unproved = sorted(set(modules) - {unit for unit, _, _ in results})
for unit in unproved:
    print(f"equiv: module {unit} of the netlist was not proved")
print(f"equiv: {sum(1 for r in results if r[1] == 0)} of {len(modules)} modules proved, "
      f"{sum(r[2] for r in results)} s in all")
if failed or unproved:
    print(f"equiv: {args.top} FAILED")
    sys.exit(1)
print(f"equiv: {args.top} passed, unit by unit")
