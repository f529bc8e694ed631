#!/usr/bin/env python3
# Memory-3 slot-time tables
"""Slot-time bound of the table check and the memory-3 timing tables."""

import argparse
import random
import re
import sys

import cq_common as common
from cq_common import (REG_CIRC_BASE, REG_CODE_DIM, REG_NORM, REG_POST_CFG, REG_PRIOR_CLASS, REG_PRIOR_X,
                       REG_PRIOR_Z, REG_STRENGTH_HI, REG_STRENGTH_LO)

ROOT = common.REPO

SPAN = common.SPAN
NUM_PROC = common.NUM_PROC
WINDOW = common.WINDOW
BLOCK_ROWS = common.BLOCK_ROWS
LAYER_MAX = common.LAYER_MAX
MEMORY = common.MEMORY
BUDGET = 320
WRITE_LATENCY = 4
PHASE_CYCLES = 7
ACC_REUSE_LEFT = 3
FIRST_READ = 5
FINISH_LAG = 2
CAPTURE_Z_LAG = 2
FOLD_WALK_PIPE = 4
SIDE_Z = 1
WALKS = 8
SEED = 3

def read_constant(path, pattern):
    """Read one integer constant from an RTL package, the last match winning."""
    text = (ROOT / path).read_text()
    found = re.findall(pattern, text)
    if not found:
        sys.exit("{}: no match for {}".format(path, pattern))
    return int(found[-1])


def edge_depth():
    cap = read_constant("rtl/cq_proc_pkg.sv", r"EDGE_DEPTH_CAP\s*=\s*(\d+)\s*;")
    return min(2 * LAYER_MAX, cap)


def drain_limit():
    return read_constant("rtl/cq_pkg.sv", r"PROC_DRAIN_LIMIT\s*=\s*(\d+)\s*;")


def post_limits(drain):
    """POST_D_LIMIT (D) and POST_RELEASE_SHIFT_CYCLES (F) as cq_pkg forms them."""
    result_limit = read_constant("rtl/cq_pkg.sv", r"POST_RESULT_LIMIT\s*=\s*(\d+)\s*;")
    walk = 2 * BLOCK_ROWS + 4
    return drain + 2 + (2 * BLOCK_ROWS + 3) + 2 + result_limit + walk - 1, walk + 5


def span_offset(phase_b, step):
    return (2, 1, 0)[step] if phase_b else (1, 0, 2)[step]


def proc_side(proc, phase_b):
    return (proc % 2) ^ int(phase_b)


class Walk:
    """One walk of one side in one phase, over every entry or the oldest processor's."""

    def __init__(self, rows, phase_b, oldest):
        self.rows = rows
        self.phase_b = phase_b
        self.layers = []
        for position in range(BLOCK_ROWS * SPAN):
            row = position // SPAN
            offset = span_offset(phase_b, position % SPAN)
            live = [not oldest or offset + coupling <= SPAN - 1 for coupling, _ in rows[row]]
            if any(live):
                self.layers.append((position, row, offset, live))
        self.figure = PHASE_CYCLES
        self.backlog = 0
        self.second_count = 0
        self.second_unshared = 0
        self.zero_reads = None
        reads = 0
        for index, (position, row, offset, live) in enumerate(self.layers):
            count = sum(live)
            if offset == 0 and self.zero_reads is None:
                self.zero_reads = reads
            reads += count
            self.figure += count
            if index == 0:
                self.backlog = 0
                continue
            depends = self.depends(index)
            if index == 1:
                self.second_count = count
                self.second_unshared = count - sum(depends)
            shared = sum(depends)
            previous = self.layers[index - 1]
            if previous[0] + 1 != position and shared:
                wait = WRITE_LATENCY + sum(previous[3]) - count
            else:
                wait = WRITE_LATENCY - (count - shared)
            wait = max(0, wait)
            refused = self.refused(index, depends) if index >= 2 else 0
            self.figure += wait + refused + self.backlog
            self.backlog = max(0, sum(previous[3]) - count - wait)
        if oldest and not phase_b and self.layers and self.layers[-1][2] == SPAN - 1:
            self.figure += 3 + self.backlog

    def word(self, layer, entry):
        _, row, offset, _ = layer
        coupling, block = self.rows[row][entry]
        return offset + coupling, block

    def depends(self, index):
        layer = self.layers[index]
        previous = self.layers[index - 1]
        words = {self.word(previous, e) for e, on in enumerate(previous[3]) if on}
        return [on and self.word(layer, e) in words for e, on in enumerate(layer[3])]

    def rank(self, layer, entry):
        position, row, offset, live = layer
        has_next = position + 1 < BLOCK_ROWS * SPAN
        marked = [False] * len(live)
        next_offset = span_offset(self.phase_b, (position + 1) % SPAN)
        reversed_order = next_offset > offset
        if has_next:
            next_row = (position + 1) // SPAN
            next_words = {(next_offset + c, b) for c, b in self.rows[next_row]}
            marked = [self.word(layer, e) in next_words for e in range(len(live))]

        def key(e):
            coupling, block = self.rows[row][e]
            if reversed_order:
                coupling = 3 - coupling
            return coupling * 16 + block

        rank = 0
        for other, on in enumerate(live):
            if not on or other == entry:
                continue
            if (marked[other] and not marked[entry]) or (
                    marked[other] == marked[entry] and
                    (key(other) < key(entry) or (key(other) == key(entry) and other < entry))):
                rank += 1
        return rank

    def refused(self, index, depends):
        layer = self.layers[index]
        previous = self.layers[index - 1]
        older = self.layers[index - 2]
        larger = max(sum(previous[3]), sum(older[3]))
        result = 0
        picked = 0
        for entry, on in enumerate(layer[3]):
            if picked == 3:
                break
            if not on or depends[entry]:
                continue
            for other, other_on in enumerate(older[3]):
                if other_on and self.word(older, other) == self.word(layer, entry):
                    candidate = self.rank(older, other) + WRITE_LATENCY - larger - picked
                    result = max(result, candidate)
            picked += 1
        return result


def pair_wait(reader, neighbour, down, shifted):
    """Wait of the reader's first layer for a neighbour's last two layers at a barrier."""
    if not reader.layers or not neighbour.layers:
        return 0
    head = reader.layers[0]
    tail = neighbour.layers[-1]
    before = neighbour.layers[-2] if len(neighbour.layers) > 1 else None
    lift = shifted + (0 if down else SPAN)
    tail_words = {}
    for entry, on in enumerate(tail[3]):
        if on:
            position, block = neighbour.word(tail, entry)
            key = (position + lift, block)
            tail_words[key] = max(tail_words.get(key, 0), neighbour.rank(tail, entry))
    before_words = set()
    if before is not None:
        for entry, on in enumerate(before[3]):
            if on:
                position, block = neighbour.word(before, entry)
                before_words.add((position + lift, block))
    base = WRITE_LATENCY + neighbour.backlog - PHASE_CYCLES
    lead = base + sum(tail[3]) - sum(head[3])
    reads_before = 0
    for entry, on in enumerate(head[3]):
        if not on:
            continue
        position, block = reader.word(head, entry)
        word = (position + (SPAN if down else 0), block)
        if word in before_words:
            lead = max(lead, base - reads_before)
        if word in tail_words:
            lead = max(lead, base + tail_words[word] + 1 - reads_before)
        reads_before += 1
    return max(0, lead)


def walk_hold(walk, index, edge, drain):
    """Hold of a walk's first reads or finish by the capture and the folds after a shift."""
    phase_b = index & 1
    side = (index >> 1) & 1
    last = index >> 2
    proc = NUM_PROC - 1 if last else NUM_PROC - 2
    capture_done = drain + CAPTURE_Z_LAG + 2
    fold_z_done = drain + CAPTURE_Z_LAG + FOLD_WALK_PIPE + BLOCK_ROWS
    fold_x_done = fold_z_done + BLOCK_ROWS
    hold = 0
    if not walk.layers:
        first = 0
    else:
        first = sum(walk.layers[0][3])
    fold_target = SPAN * proc + SPAN - 1 >= WINDOW - MEMORY and proc_side(proc, phase_b) == side
    if fold_target and walk.layers:
        slack = edge - first - WRITE_LATENCY
        if walk.second_unshared < walk.second_count:
            slack = min(slack, walk.second_unshared - WRITE_LATENCY)
        candidate = walk.second_count - WRITE_LATENCY
        if first > ACC_REUSE_LEFT:
            candidate -= first - ACC_REUSE_LEFT
        slack = max(0, min(slack, candidate))
        done = fold_z_done if side == SIDE_Z else fold_x_done
        hold = max(hold, done - first - (FIRST_READ + FINISH_LAG - 1) - slack)
    if not last and proc_side(0, phase_b) == side and walk.zero_reads is not None:
        hold = max(hold, capture_done - FIRST_READ - walk.zero_reads)
    return hold


def slot_bound(rows_by_side, edge, drain, post=None):
    """Slot-time bound of a bank, with the memory-3 terms when an entry has coupling 3.

    A bank that enables the post-processor passes post as (D, F) and is bounded by
    max(A + R, D) + max(B, F). R is 0 in the shipped build, which is the one modelled here,
    because no phase-A layer finishes on a correction fold target before the release."""
    largest_a, largest_b, memory3 = phase_figures(rows_by_side, edge, drain)
    if post is None:
        return largest_a + largest_b, memory3
    post_d_limit, release_shift = post
    return max(largest_a, post_d_limit) + max(largest_b, release_shift), memory3


def phase_figures(rows_by_side, edge, drain):
    """Phase-A and phase-B figures of a bank, the memory-3 terms included."""
    walks = []
    for index in range(WALKS):
        phase_b = index & 1
        side = (index >> 1) & 1
        last = index >> 2
        walks.append(Walk(rows_by_side[side], phase_b, last))
    memory3 = any(coupling == MEMORY for rows in rows_by_side for entries in rows
                  for coupling, _ in entries)
    if not memory3:
        largest_a = max(walks[index].figure for index in range(0, WALKS, 2))
        largest_b = max(walks[index].figure for index in range(1, WALKS, 2))
        return largest_a, largest_b, memory3
    largest_a = 0
    largest_b = 0
    floor_b = 0
    for index, walk in enumerate(walks):
        phase_b = index & 1
        side = (index >> 1) & 1
        last = index >> 2
        pairs = [(True, 0), (False, 0), (False, 1)] if not last else [(True, 0)]
        if NUM_PROC <= 2 and not last:
            pairs = [(False, 1)]
        barrier = 0
        for down, neighbour_last in pairs:
            neighbour = walks[(neighbour_last << 2) | (side << 1) | (1 - phase_b)]
            barrier = max(barrier, pair_wait(walk, neighbour, down, 1 - phase_b))
        hold = walk_hold(walk, index, edge, drain)
        total = walk.figure + barrier
        if phase_b:
            largest_b = max(largest_b, total)
            floor_b = max(floor_b, hold)
        else:
            largest_a = max(largest_a, walk.figure + max(barrier, hold))
    return max(largest_a, floor_b), largest_b, memory3


def read_apb(path):
    """Rows of both sides from a shadow bank load."""
    rows = [[[] for _ in range(BLOCK_ROWS)] for _ in range(common.NUM_SIDES)]
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if not line:
                continue
            address, data = (int(field, 16) for field in line.split())
            if not REG_CIRC_BASE <= address < REG_CIRC_BASE + 0x400 or not data >> 31:
                continue
            word = (address - REG_CIRC_BASE) >> 2
            side, row = word // 128, (word // 16) % 8
            if row < BLOCK_ROWS:
                rows[side][row].append(((data >> 8) & 3, (data >> 4) & 0xF))
    return rows


def read_post(path):
    """Enable bit of the last POST_CFG write of a shadow bank load."""
    enable = False
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                address, data = (int(field, 16) for field in line.split())
                if address == REG_POST_CFG:
                    enable = bool(data & 1)
    return enable


def legal(rows):
    if sum(len(entries) for entries in rows) > common.SIDE_CIRC_MAX:
        return False
    return all(len(entries) <= LAYER_MAX and len(set(entries)) == len(entries) for entries in rows)


def mutate(rows, rng):
    """Move, exchange or recouple one entry of one row."""
    rows = [list(entries) for entries in rows]
    row = rng.randrange(BLOCK_ROWS)
    entries = rows[row]
    choice = rng.randrange(3)
    if choice == 0 and len(entries) > 1:
        first, second = rng.sample(range(len(entries)), 2)
        entries[first], entries[second] = entries[second], entries[first]
    elif choice == 1:
        index = rng.randrange(len(entries))
        entries[index] = (rng.randrange(MEMORY + 1), entries[index][1])
    else:
        index = rng.randrange(len(entries))
        entries.insert(rng.randrange(len(entries)), entries.pop(index))
    return rows


def bound_of(rows, edge, drain):
    return slot_bound((rows, rows), edge, drain)[0]


def search(edge, drain):
    """Find a memory-3 table with a bound of exactly the budget and one just over it."""
    rng = random.Random(SEED)
    rows = [list(entries) for entries in read_apb(common.CASES / "slot_accepted.apb")[0]]
    rows[0][0] = (3, rows[0][0][1])
    rows[4][7] = (3, rows[4][7][1])
    bound = bound_of(rows, edge, drain)
    print("start: bound {} cycles".format(bound))
    for step in range(20000):
        candidate = mutate(rows, rng)
        if not legal(candidate) or not any(c == MEMORY for entries in candidate for c, _ in entries):
            continue
        value = bound_of(candidate, edge, drain)
        if value <= BUDGET and (value >= bound or bound > BUDGET or rng.random() < 0.05):
            rows, bound = candidate, value
        elif bound > BUDGET and value < bound:
            rows, bound = candidate, value
        if bound == BUDGET:
            print("accepted table at step {}: bound {} cycles".format(step, bound))
            break
    if bound != BUDGET:
        sys.exit("no memory-3 table with a bound of {} found".format(BUDGET))
    for step in range(20000):
        over = mutate(rows, rng)
        if not legal(over) or not any(c == MEMORY for entries in over for c, _ in entries):
            continue
        value = bound_of(over, edge, drain)
        if value == BUDGET + 1:
            print("refused table at step {}: bound {} cycles".format(step, value))
            return rows, over
    sys.exit("no memory-3 table with a bound of {} found".format(BUDGET + 1))


def write_apb(name, rows, title, command):
    path = common.CASES / "{}.apb".format(name)
    prior = common.quantized_prior(0.003)
    with open(path, "w") as handle:
        handle.write("# Generated by {}, do not edit\n".format(command))
        handle.write("# {}, rows of {} entries on both sides, not a code\n".format(
            title, [len(entries) for entries in rows]))
        handle.write("# format: address data, both hexadecimal, one APB write a line\n")
        writes = [
            (REG_CODE_DIM, BLOCK_ROWS | (common.DATA_BLOCKS << 8) | (common.MEAS_BLOCKS << 16),
             "code dimensions"),
            (REG_NORM, 6, "normalization 6/8"),
            (REG_PRIOR_CLASS, sum(1 << (2 * block) for block in
                                  range(common.DATA_BLOCKS, common.COL_BLOCKS)),
             "prior class per column block"),
            (REG_PRIOR_X, prior | (prior << 8), "prior_x class values [{0}, {0}, 0, 0]".format(prior)),
            (REG_PRIOR_Z, prior | (prior << 8), "prior_z class values [{0}, {0}, 0, 0]".format(prior)),
            (REG_STRENGTH_LO, 0x22222222, "strength 0..7"),
            (REG_STRENGTH_HI, 0x22222222, "strength 8..15"),
        ]
        for side in range(common.NUM_SIDES):
            for row in range(BLOCK_ROWS):
                for index in range(LAYER_MAX):
                    data = 0
                    if index < len(rows[row]):
                        coupling, block = rows[row][index]
                        shift = (3 * row + 5 * index + coupling) % common.CIRC
                        data = shift | (block << 4) | (coupling << 8) | (1 << 31)
                    address = REG_CIRC_BASE + 4 * ((side * 8 + row) * 16 + index)
                    writes.append((address, data, "{} block row {}".format(common.SIDE_NAMES[side], row)))
        previous = None
        for address, data, group in writes:
            if group != previous:
                handle.write("# {}\n".format(group))
                previous = group
            handle.write("{:04X} {:08X}\n".format(address, data))
    print("  wrote {}".format(path))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--write", action="store_true",
                        help="search for slot_m3_accepted (bound 320) and slot_m3_refused (bound 321) "
                        "and write them to dv/tests/cases")
    parser.add_argument("--bound", nargs="*", default=[], help="print the bound of these .apb files")
    args = parser.parse_args()
    edge = edge_depth()
    drain = drain_limit()
    post = post_limits(drain)
    print("edge buffer {} words, drain limit {} cycles, correction folds within {} cycles, "
          "phase B with the post-processor at least {} cycles".format(edge, drain, *post))
    for path in args.bound:
        enable = read_post(path)
        bound, memory3 = slot_bound(read_apb(path), edge, drain, post if enable else None)
        print("{}: {} bank{}, bound {} cycles, {}".format(
            path, "memory-3" if memory3 else "memory-2", " with the post-processor" if enable else "",
            bound, "accepted" if bound <= BUDGET else "refused"))
    if args.write:
        accepted, refused = search(edge, drain)
        command = "python3 dv/scripts/cq_slot_tables.py --write"
        write_apb("slot_m3_accepted", accepted, "memory-3 table that the check accepts, bound 320", command)
        changed = [row for row in range(BLOCK_ROWS) if accepted[row] != refused[row]]
        write_apb("slot_m3_refused", refused, "slot_m3_accepted with block row {} changed, bound {}".format(
            changed[0], bound_of(refused, edge, drain)), command)


if __name__ == "__main__":
    main()
