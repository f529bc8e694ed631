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


# Name the ports of a module from its header
def port_names(text):
    header = text.split(";", 1)[0]
    ports = header.split("(", 1)[1].rsplit(")", 1)[0] if "(" in header else ""
    return {port.strip() for port in ports.split(",") if port.strip()}


# Write the reference of one RTL module as a single module of another name
def write_reference(module, parameters, boxes, folder, name, label):
    command = ["gatesyn", "ref", "--top", module, "--ignore-assertions", "--boxes-by-parameters",
               "-o", f"in/{name}.v", "--findings", f"in/{name}.findings.txt"]
    for parameter in parameters:
        command += ["-G", parameter]
    for box in boxes:
        command += ["--blackbox", box]
    for library in macro_libraries:
        command += ["--lib", library]
    command += ["-F", file_list]
    with open(os.path.join(folder, f"{name}.log"), "w") as log:
        status = subprocess.call(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT)
    path = os.path.join(folder, "in", f"{name}.v")
    findings = os.path.join(folder, "in", f"{name}.findings.txt")
    if status != 0 or not os.path.isfile(path):
        print(f"equiv: the reference of {module} could not be written, log in {folder}/{name}.log")
        return False
    stops = [line for line in open(findings) if line.startswith("stop")]
    if stops:
        print("".join(stops), end="")
        print(f"equiv: the reference of {module} was stopped")
        return False
    for line in open(findings):
        if re.match(r"(x|z|undriven|latch|full_case|parallel_case|timing) ", line):
            print(f"eqcheck: finding: {label}: {line.rstrip()}")
    return True


# Link the stages of the synthesis run into a working folder, or copy them where no link can
# be made, because the checker refuses symbolic links and each copy takes some 140 MB
def place_stages(target):
    try:
        shutil.copytree(os.path.join(synth_dir, "stages"), target, copy_function=os.link)
    except OSError:
        shutil.rmtree(target, ignore_errors=True)
        shutil.copytree(os.path.join(synth_dir, "stages"), target)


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
    if not write_reference(module, parameters, boxed, folder, "ref", unit):
        print(f"equiv: unit {unit}: FAILED")
        failed = True
        continue

    # Match each kept instance with the box of the same name in the reference
    boxes_path = os.path.join(folder, "in", "ref.v.boxes")
    box_parameters = {}
    box_ports = {}
    if os.path.isfile(boxes_path):
        text = open(boxes_path).read()
        for match in re.finditer(r"^//\s*(\S+):\s*\S+\s*#\((.*)\)\s*$", text, re.M):
            box_parameters[match.group(1)] = re.findall(r"\.(\w+)\(([^()]*)\)", match.group(2))
        for match in re.finditer(r"^\s*module\s+(\S+?)\s*\(([^)]*)\)\s*;", text, re.M):
            box_ports[match.group(1)] = port_names(f"({match.group(2)})")
    reference = open(os.path.join(folder, "in", "ref.v")).readlines()
    reference_boxes = {}
    for number, line in enumerate(reference):
        match = instance_pattern.match(line)
        if match and match.group(1) in box_ports:
            reference_boxes[match.group(2)] = (number, match.group(1))
    candidate = list(modules[unit])
    merged = []
    merged_ok = True
    for number, child, instance in children:
        if instance not in reference_boxes:
            print(f"equiv: unit {unit}: instance {instance} of {child} has no box in the reference")
            failed = True
            continue
        reference_line, box = reference_boxes[instance]
        child_parameters = [f"{name}={value}" for name, value in box_parameters.get(box, [])]

        # A unit whose ports the steps changed cannot be a box. It is proved here with its
        # parent, against its own RTL module in place of the box.
        ports = port_names("".join(modules[child]))
        if ports != box_ports[box]:
            added = sorted(ports - box_ports[box])
            lost = sorted(box_ports[box] - ports)
            print(f"equiv: unit {child}: its ports differ from those of {rtl_module(child)} "
                  f"(added: {' '.join(added) or 'none'}; missing: {' '.join(lost) or 'none'}), "
                  f"so it is proved within {unit}")
            if instances(modules[child], modules):
                print(f"equiv: unit {child} holds kept units and cannot be proved within {unit}")
                merged_ok = False
                continue
            plain = re.sub(r"\W", "_", child.lstrip("\\"))
            name = f"merged_{len(merged)}"
            if not write_reference(rtl_module(child), child_parameters, [], folder, name, child):
                merged_ok = False
                continue
            path = os.path.join(folder, "in", f"{name}.v")
            text = open(path).read()
            text = re.sub(rf"^(\s*module\s+){re.escape(rtl_module(child))}\b", rf"\g<1>{plain}_rtl",
                          text, count=1, flags=re.M)
            open(path, "w").write(text)
            reference[reference_line] = reference[reference_line].replace(box, f"{plain}_rtl", 1)
            candidate[number] = candidate[number].replace(child, f"{plain}_netlist", 1)
            body = list(modules[child])
            body[0] = body[0].replace(child, f"{plain}_netlist", 1)
            candidate += ["\n"] + body
            merged.append((child, f"in/{name}.v"))
            continue

        candidate[number] = candidate[number].replace(child, box, 1)
        if child in parameters_of:
            if parameters_of[child] != child_parameters:
                print(f"equiv: {child} stands for two sets of parameters")
                failed = True
            continue
        parameters_of[child] = child_parameters
        queue.append((child, child_parameters))
    if not merged_ok:
        print(f"equiv: unit {unit}: FAILED")
        failed = True
        for child, _ in merged:
            results.append((child, 1, 0))
        continue
    with open(os.path.join(folder, "in", "ref.v"), "w") as handle:
        handle.writelines(reference)

    # Give an escaped copy a plain name, as the checker takes for a top
    candidate_top = unit
    if unit.startswith("\\"):
        candidate_top = re.sub(r"\W", "_", unit[1:])
        candidate[0] = candidate[0].replace(unit, candidate_top, 1)
    with open(os.path.join(folder, "in", "net.v"), "w") as handle:
        handle.writelines(candidate)
    place_stages(os.path.join(folder, "in", "stages"))

    # Write the job
    boxes = ["in/ref.v.boxes"] if os.path.isfile(boxes_path) else []
    inputs = ["in/ref.v"] + [path for _, path in merged] + boxes
    candidates = ["in/net.v"] + boxes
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
    for child, _ in merged:
        results.append((child, status, 0))
        print(f"equiv: unit {child}: exit status {status} within {unit}")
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
