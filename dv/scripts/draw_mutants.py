#!/usr/bin/env python3
# Mutant draw

import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "unit", "class", "operator", "old", "new", "test", "note"]

# Unit and test of every file that takes mutants
FILES = {
    "cq_store.sv": ("store", "store"),
    "cq_store_bank.sv": ("store", "store"),
    "cq_store_scoreboard.sv": ("store", "store"),
    "cq_store_state.sv": ("store", "store"),
    "cq_store_syndrome.sv": ("store", "store"),
    "cq_ram_1r2w.sv": ("store", "store"),
    "cq_window_proc.sv": ("window_proc", "window_proc"),
    "cq_proc_issue.sv": ("window_proc", "window_proc"),
    "cq_proc_read.sv": ("window_proc", "window_proc"),
    "cq_proc_check.sv": ("window_proc", "window_proc"),
    "cq_proc_walk.sv": ("window_proc", "window_proc"),
    "cq_proc_writeback.sv": ("window_proc", "window_proc"),
    "cq_ingest.sv": ("ingest", "top_errors"),
    "cq_bin_buffer.sv": ("bin_buffer", "top_soft_mix"),
    "cq_regs.sv": ("regs", "top_errors"),
    "cq_cfg_tables.sv": ("cfg_tables", "top_swap"),
    "cq_cfg_slot_check.sv": ("cfg_tables", "top_slot_refused"),
    "cq_cfg_slot_memory3.sv": ("cfg_tables", "top_slot_refused"),
    "cq_prior.sv": ("prior", "top_continuous"),
    "cq_chain_seq.sv": ("chain", "top_back_to_back"),
    "cq_seq_phase.sv": ("chain", "top_back_to_back"),
    "cq_commit.sv": ("commit", "top_continuous"),
    "cq_commit_walk.sv": ("commit", "top_continuous"),
    "cq_obs_flips.sv": ("obs", "top_continuous"),
    "cq_obs_frame.sv": ("obs", "top_continuous"),
    "cq_fifo.sv": ("common", "top_continuous"),
    "cq_fifo_ctrl.sv": ("common", "top_continuous"),
    "cq_ram_1r1w.sv": ("common", "top_continuous"),
    "cq_ram_size_check.sv": ("common", "top_continuous"),
    "cq_ram_1r1w_reg.sv": ("ingest", "top_soft_mix"),
    "cq_reset_sync.sv": ("common", "top_reset"),
    "cq_result_dma.sv": ("result_dma", "result_dma"),
    "cq_post.sv": ("post", "post"),
    "cq_post_engine.sv": ("post", "post"),
    "cq_post_basis.sv": ("post", "post"),
}

# Files of a feature's draw, each with the test that runs the feature on its lines
FEATURES = {
    "post": {
        "cq_post.sv": "post",
        "cq_post_engine.sv": "post",
        "cq_post_basis.sv": "post",
        "cq_commit.sv": "top_post_every_round",
        "cq_commit_walk.sv": "top_post_every_round",
        "cq_store.sv": "top_post_every_round",
        "cq_store_bank.sv": "top_post_every_round",
        "cq_chain_seq.sv": "top_post_m3_every_round",
        "cq_seq_phase.sv": "top_post_m3_every_round",
        "cq_window_proc.sv": "top_post_m3_every_round",
        "cq_cfg_tables.sv": "top_post_boundaries",
        "cq_cfg_slot_check.sv": "top_post_short_phase_b",
        "cq_cfg_slot_memory3.sv": "top_post_short_phase_b",
        "cq_regs.sv": "top_post_registers",
        "cq_obs_frame.sv": "top_post_every_round",
    },
}
# Every part of the result DMA takes its unit test
DMA_PREFIX = "cq_dma_"
EXCLUDED = {"cq_pkg.sv", "cq_proc_pkg.sv", "cq_cfg_slot_pkg.sv", "cq_top.sv"}

# Classification words
CONTROL_FILES = {
    "cq_chain_seq.sv", "cq_seq_phase.sv", "cq_ingest.sv", "cq_regs.sv", "cq_cfg_tables.sv",
    "cq_cfg_slot_check.sv", "cq_cfg_slot_memory3.sv",
    "cq_proc_walk.sv", "cq_proc_issue.sv", "cq_store_scoreboard.sv", "cq_fifo.sv", "cq_fifo_ctrl.sv",
    "cq_reset_sync.sv",
}
CONTROL_WORDS = re.compile(
    r"(valid|ready|en|enable|we|re|state|count|cnt|ptr|\w*addr|busy|stall|start|done|pending|"
    r"req|request|ack|push|pop|full|empty|phase|slot|head|tail|idle|shift|drain|drained|abort|"
    r"aborted|flush|first|last|final|swap|issue|issued|walk|gap|error|irq|running|active|live|"
    r"hold|sel|select|forward|block|blocked|layer|index|opened|closed|retire|plan|step|row|"
    r"entry|hit|here|fresh|bank|side|tag|set|clear|write|read|update|level|mode|owed|match|"
    r"matches|wait|used|bad|repeat|onehot|position|offset|accept|wanted|inc|dec|capture|"
    r"taken)\d*")
DATAPATH_WORDS = re.compile(
    r"(post|posterior|msg|message|cmsg|c2v|v2c|chan|syn|syndrome|event|events|fault|faults|flip|"
    r"flips|min|mag|sign|signs|parity|llr|prior|strength|norm|residual|mask|rotated|product|"
    r"frame|word|\w*data|sum|scaled|clipped|refreshed|updated|bits|value)\d*")
STAGE_SUFFIX = re.compile(r"_(q|d|n|r\d+|\d+|x|z|next)$")

# Lines that are never candidates
SKIP_LINE = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|package|interface|"
    r"for|always_ff|always_comb|always_latch|initial|final|assert|assume|cover|`)\b"
    r"|^\s*\.|\$\w+|\bunused\w*\s*(=|<=)|\bbegin\s*:\s*g_|^\s*(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
TYPED_DECL = re.compile(r"^\s*(\w+::)?\w+_[te]\b")


def unit_of(name):
    if name.startswith(DMA_PREFIX):
        return ("result_dma", "result_dma")
    return FILES.get(name)


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def names(text):
    """Words of every signal named in the text, stage and side suffixes removed."""
    text = re.sub(r"\[[^\[\]]*\]", "", re.sub(r"\[[^\[\]]*\]", "", text))
    result = []
    for name in re.findall(r"[A-Za-z_][\w.]*", text):
        last = name.split(".")[-1]
        while STAGE_SUFFIX.search(last):
            last = STAGE_SUFFIX.sub("", last)
        if last and not last.isupper():
            result.append([word.lower() for word in name.split(".")[:-1] + last.split("_")])
    return result


def classify(name, code, driven):
    """Class of a line from the signal it drives, or else the signals it tests."""
    if driven and re.search(rf"(<=|=)\s*{re.escape(driven)}\s*[+-]\s*1'b1\s*;", code):
        return "control"
    signals = names(driven) if driven else names(code)
    for words in ([signal[-1]] for signal in signals), signals:
        found = [word for signal in words for word in signal]
        if any(CONTROL_WORDS.fullmatch(word) for word in found):
            return "control"
        if any(DATAPATH_WORDS.fullmatch(word) for word in found):
            return "datapath"
    return "control" if name in CONTROL_FILES else "datapath"


def depths(code):
    """Per character: bracket depth, inside a range or constant select, inside any select."""
    result = []
    stack = []
    for index, char in enumerate(code):
        fixed = any(kind == "[" and ranged for kind, ranged in stack)
        selected = any(kind == "[" for kind, _ in stack)
        result.append((len(stack), fixed, selected))
        if char in "([{":
            ranged = False
            if char == "[":
                level = 0
                for position in range(index + 1, len(code)):
                    other = code[position]
                    if other in "([{":
                        level += 1
                    elif other in ")]}":
                        if level == 0:
                            inside = code[index + 1:position]
                            ranged = ranged or not re.search(r"[a-z]", inside)
                            break
                        level -= 1
                    elif other == ":" and level == 0:
                        ranged = True
            stack.append((char, ranged))
        elif char in ")]}" and stack:
            stack.pop()
    return result


def assignment_at(code):
    """Index of the statement's own <= or =, or -1."""
    masked = "".join("_" if selected else char
                     for char, (_, _, selected) in zip(code, depths(code)))
    match = re.match(r"^\s*(assign\s+)?[\w.\[\]{},:'\s]*?(?<![<>=!|&^])(\|=|&=|\^=|<=|=)(?!=)",
                     masked)
    if match and not re.match(r"^\s*(if|else|end|case|return)\b", code):
        return match.start(2)
    return -1


# Operators, in the order of the fixed list
def op_eq_ne(code):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        new = "!=" if match.group(1) == "==" else "=="
        yield match.start(), match.end(), new


def op_lt_le(code):
    skip = assignment_at(code)
    for match in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code):
        if match.start() == skip or code[match.start() - 1:match.start()] in ("<", ">"):
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        yield match.start(), match.end(), swap[match.group(1)]


def op_and_or(code):
    for match in re.finditer(r"&&|\|\|", code):
        yield match.start(), match.end(), "||" if match.group() == "&&" else "&&"


def op_invert(code):
    match = re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", code)
    if not match:
        return
    start = match.end() - 1
    level = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            level += 1
        elif code[index] == ")":
            level -= 1
            if level == 0:
                condition = code[start + 1:index]
                yield start, index + 1, f"(!({condition}))"
                return


def op_add_sub(code):
    info = depths(code)
    for match in re.finditer(r"(?<=[\w)\]'\s])\s*([+\-])(?![+\-:=])", code):
        position = match.start(1)
        if info[position][1] or code[position - 1:position] in ("+", "-"):
            continue
        before = code[:position].rstrip()
        if not before or before[-1] in "=(,?:&|^!~<>{[":
            continue
        yield position, position + 1, "-" if match.group(1) == "+" else "+"


def op_const_bit(code):
    for match in re.finditer(r"1'b([01])\b", code):
        yield match.start(), match.end(), "1'b0" if match.group(1) == "1" else "1'b1"
    for match in re.finditer(r"(?<![\w'])'([01])(?!\w)", code):
        yield match.start(), match.end(), "'0" if match.group(1) == "1" else "'1"


def op_off_by_one(code):
    info = depths(code)
    for match in re.finditer(r"(?<![\w'.])(\d+)?'d(\d+)\b|(?<![\w'.$])(\d+)(?![\w'.{])", code):
        if info[match.start()][2]:
            continue
        if match.group(2) is not None:
            width = int(match.group(1)) if match.group(1) else 32
            value = int(match.group(2)) + 1
            if value >= 2 ** width:
                value -= 2
            prefix = match.group(1) or ""
            yield match.start(), match.end(), f"{prefix}'d{value}"
        else:
            yield match.start(), match.end(), str(int(match.group(3)) + 1)


def operand_end(code, start):
    index = start
    while index < len(code) and code[index] in " ~!":
        index += 1
    if index < len(code) and code[index] in "({":
        closing = {"(": ")", "{": "}"}[code[index]]
        level = 0
        for position in range(index, len(code)):
            if code[position] == code[index]:
                level += 1
            elif code[position] == closing:
                level -= 1
                if level == 0:
                    return position + 1
        return -1
    match = re.match(r"[A-Za-z_][\w]*(::\w+)?(\s*\[[^\]]*\]|\.\w+)*", code[index:])
    return index + match.end() if match and match.end() else -1


def op_xor_drop(code):
    for match in re.finditer(r"(?<=[\w)\]}])\s*\^(?![~^=])", code):
        end = operand_end(code, match.end())
        if end > 0:
            yield match.start(), end, ""


def op_ternary_swap(code):
    info = depths(code)
    for mark in [i for i, char in enumerate(code) if char == "?"]:
        level = info[mark][0]
        colon = end = -1
        nested = 0
        for index in range(mark + 1, len(code)):
            depth = info[index][0]
            char = code[index]
            if depth < level or (depth == level and char in ");,}"):
                if colon > 0 and (char == ";" or depth < level):
                    end = index
                break
            if depth == level and char == "?":
                nested += 1
            elif depth == level and char == ":":
                if nested:
                    nested -= 1
                elif colon < 0:
                    colon = index
        if colon < 0 or end < 0:
            continue
        first = code[mark + 1:colon].strip()
        second = code[colon + 1:end].strip()
        if first and second and first != second and "?" not in second:
            yield mark, end, f"? {second} : {first}"


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("and_or", op_and_or),
    ("invert", op_invert),
    ("add_sub", op_add_sub),
    ("const_bit", op_const_bit),
    ("off_by_one", op_off_by_one),
    ("xor_drop", op_xor_drop),
    ("ternary_swap", op_ternary_swap),
]


def candidates(rtl):
    """Every candidate line with its class and the faults that apply to it."""
    files = sorted(path.name for path in rtl.glob("cq_*.sv"))
    unknown = [name for name in files
               if unit_of(name) is None and name not in EXCLUDED]
    if unknown:
        sys.exit(f"draw: no unit is known for {', '.join(unknown)}")
    result = []
    for name in files:
        if name in EXCLUDED:
            continue
        lines = (rtl / name).read_text().splitlines()
        texts = [line.strip() for line in lines]
        in_header = in_typedef = False
        driven = ""
        reset_depth = 0
        for number, line in enumerate(lines, start=1):
            code = code_part(line)
            stripped = code.strip()

            # Follow the driven signal over continuation lines
            target = assignment_at(code)
            if target >= 0:
                driven = re.sub(r"^\s*assign\s+", "", code[:target]).strip()
            statement = driven
            if stripped.endswith((";", "begin", "end")) or re.match(r"^(end\s+)?(else\s+)?if\b",
                                                                    stripped):
                driven = ""

            # Follow the reset branch of a flop block
            in_reset = reset_depth > 0
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
                reset_depth = 1
            elif reset_depth:
                for token in re.findall(r"\b(begin|end)\b", code):
                    reset_depth += 1 if token == "begin" else -1
                    if reset_depth == 0:
                        break

            if re.match(r"^\s*module\b", code):
                in_header = True
            if in_header:
                in_header = not re.match(r"^\s*\)\s*;", code)
                continue
            if re.match(r"^\s*typedef\b", code) and "{" in code:
                in_typedef = True
            if in_typedef:
                in_typedef = "}" not in code
                continue
            if not stripped or stripped.startswith("//") or SKIP_LINE.search(code):
                continue
            if TYPED_DECL.match(code) and assignment_at(code) < 0:
                continue
            if texts.count(line.strip()) > 1:
                continue
            faults = []
            for operator, function in OPERATORS:
                edits = list(function(code))
                if edits:
                    faults.append((operator, edits))
            kind = classify(name, code, statement)
            if faults and not (in_reset and kind == "datapath"):
                result.append((name, number, line, kind, faults))
    return result


def added_lines(rtl, name, revision):
    """Numbers of the lines of an RTL file that are new since a git revision."""
    path = (rtl / name).resolve()
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--", str(path)],
                          check=True, capture_output=True, text=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


def lines_of_commits(rtl, name, revisions):
    """Numbers of the lines of an RTL file that git blame gives to one of the revisions."""
    path = (rtl / name).resolve()
    commits = {subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", f"{revision}^{{commit}}"],
                              check=True, capture_output=True, text=True).stdout.strip()
               for revision in revisions}
    blame = subprocess.run(["git", "-C", str(ROOT), "blame", "--porcelain", "--", str(path)],
                           check=True, capture_output=True, text=True).stdout
    numbers = set()
    for commit, number in re.findall(r"^([0-9a-f]{40}) \d+ (\d+)", blame, re.MULTILINE):
        if commit in commits:
            numbers.add(int(number))
    return numbers


def shuffled(items, seed):
    """Order the items with shuf, reading its randomness from a stream seeded by the seed."""
    command = ('shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$1" -nosalt '
               '< /dev/zero 2> /dev/null) "$2"')
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(f"{item}\n" for item in items))
        listing.flush()
        output = subprocess.run(["bash", "-o", "pipefail", "-c", command, "draw", str(seed),
                                 listing.name], check=True, capture_output=True, text=True)
    return output.stdout.split()


def fault_for(seed, row_id, name, line, faults):
    # Key the choice on the row too, so that a line drawn again after a failed build
    # gets a fresh fault
    chooser = random.Random(f"{seed}:{row_id}:{name}:{line.strip()}")
    operator, edits = faults[chooser.randrange(len(faults))]
    start, end, text = edits[chooser.randrange(len(edits))]
    code = code_part(line)
    new = re.sub(r"\s+;", ";", code[:start] + text + code[end:])
    return operator, (new + line[len(code):]).strip()


def read_table(path):
    header, rows = [], []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                header.append(text)
            elif text.split("\t")[0] != "id":
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return header, rows


HEADER = """\
# Mutant table
#
# Every row is a deliberate test bug. dv/scripts/run_mutants.sh applies it to a copy of the RTL
# in build/mutants/<id>/ for mutation testing, and it is never applied to the product RTL. A
# mutant is killed when its test fails (TEST FAILED, an assertion or the cycle watchdog). A build
# error or a wall-clock time-out is no kill.
#
# The rows were drawn by python3 dv/scripts/draw_mutants.py --seed {seed}, which shuffles the
# candidate lines of each class with shuf and a random source seeded with that number, takes 15
# control and 15 datapath lines, and picks the fault of each line from this fixed list:
# eq_ne (== and !=), lt_le (< and <=, > and >=), and_or (&& and ||), invert (an if condition),
# add_sub (+ and -), const_bit (1'b1 and 1'b0, '1 and '0), off_by_one (a decimal constant plus
# one), xor_drop (one term of a XOR), ternary_swap (the two results of ?:).
#
# Candidates are the lines of rtl/cq_*.sv except cq_pkg.sv, cq_proc_pkg.sv, cq_cfg_slot_pkg.sv
# and cq_top.sv that an operator applies to. Comments, declarations, port lists and connections,
# loop headers, generate conditions, reset tests, reset values of datapath registers, lint sinks
# and lines whose text repeats in their file are not candidates.
#
# Class rule: a line takes the class of the signal it drives, or for a condition of the signals
# it tests. A counter is control. Otherwise the last word of the name, and failing that any word,
# decides: valid, ready, enable, state, count, pointer, address, select, slot, bank, row, entry,
# handshake and sequencing words make it control, and posterior, message, syndrome, event,
# fault, flip, minimum, magnitude, sign, prior, residual, mask and data words make it datapath.
# A line with neither takes the class of its file. The sequencer, ingest, registers, tables,
# processor walk and issue, store scoreboard, FIFO and reset synchronizer are control files, and
# all others are datapath files.
#
# The test column names the unit testbench for store, window_proc and result_dma rows and a
# top-level test for the others. A row names no line number. The runner finds its line by the
# text, which must occur exactly once in its file, and fails the run otherwise. A row leaves
# the table only when its mutant does not build or its line is gone or no longer unique, and
# later draws (--add) only add rows. A replacement is drawn in the class that has fewer rows.
# A note that starts with "equivalent:" marks a survivor that dv/mutants/<id>.eqy proves equal
# to the unmutated RTL, and the runner repeats that proof on every run. A note that starts
# with "waived:" gives the reason a survivor is accepted, and at most two rows may carry one.
"""


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--rtl", type=Path, default=ROOT / "rtl")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--add", action="store_true", help="append rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    parser.add_argument("--unit", help="draw only from the files of this unit")
    parser.add_argument("--since", help="draw only from lines added since this git revision")
    parser.add_argument("--skip-commits",
                        help="leave out the lines that git blame gives to these revisions (commas)")
    parser.add_argument("--feature", choices=sorted(FEATURES),
                        help="draw only from the files of this feature, each row taking its test")
    args = parser.parse_args()

    # Collect the candidates
    pool = candidates(args.rtl)
    if args.unit:
        pool = [item for item in pool if unit_of(item[0])[0] == args.unit]
    if args.feature:
        pool = [item for item in pool if item[0] in FEATURES[args.feature]]
    if args.since:
        added = {name: added_lines(args.rtl, name, args.since) for name in {item[0] for item in pool}}
        pool = [item for item in pool if item[1] in added[item[0]]]
    if args.skip_commits:
        revisions = args.skip_commits.split(",")
        skipped = {name: lines_of_commits(args.rtl, name, revisions)
                   for name in {item[0] for item in pool}}
        pool = [item for item in pool if item[1] not in skipped[item[0]]]
    by_key = {f"{name}:{number}": (name, number, line, kind, faults)
              for name, number, line, kind, faults in pool}
    for kind in ("control", "datapath"):
        count = sum(1 for item in pool if item[3] == kind)
        print(f"draw: {count} {kind} candidate lines")
    if args.list:
        for name, number, line, kind, faults in pool:
            print(f"{kind:8} {name}:{number}: {line.strip()}  [{', '.join(f[0] for f in faults)}]")
        return

    # Keep the existing rows
    header, rows = read_table(args.table)
    if rows and not args.add:
        sys.exit(f"draw: {args.table} already holds rows, so only --add can extend it")
    taken = {(row["file"].split("/")[-1], row["old"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    # Draw each class
    drawn = []
    for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
        keys = [key for key, item in by_key.items() if item[3] == kind]
        order = [key for key in shuffled(keys, args.seed)
                 if (by_key[key][0], by_key[key][2].strip()) not in taken]
        if len(order) < wanted:
            sys.exit(f"draw: only {len(order)} {kind} lines are left for {wanted} mutants")
        drawn += order[:wanted]
        print(f"draw: {kind}: {', '.join(order[:wanted])}")

    # Pick the faults and write the rows
    new_rows = []
    drawn_at = {}
    for key in sorted(drawn, key=lambda key: (by_key[key][0], by_key[key][1])):
        name, number, line, kind, faults = by_key[key]
        row_id = f"M{next_id:02d}"
        operator, new = fault_for(args.seed, row_id, name, line, faults)
        unit, test = unit_of(name)
        if args.feature:
            test = FEATURES[args.feature][name]
        drawn_at[row_id] = number
        new_rows.append({"id": row_id, "file": f"rtl/{name}", "unit": unit, "class": kind, "operator": operator, "old": line.strip(),
                         "new": new, "test": test, "note": ""})
        next_id += 1

    text = "\n".join(header) + "\n" if header else HEADER.format(seed=args.seed)
    text += "\t".join(COLUMNS) + "\n"
    for row in rows + new_rows:
        text += "\t".join(row.get(column, "") for column in COLUMNS) + "\n"
    args.table.parent.mkdir(parents=True, exist_ok=True)
    args.table.write_text(text)
    for row in new_rows:
        print(f"draw: {row['id']} {row['file']}:{drawn_at[row['id']]} {row['class']} {row['operator']}")
    print(f"draw: {len(new_rows)} rows added, {len(rows) + len(new_rows)} in {args.table.name}")


if __name__ == "__main__":
    main()
