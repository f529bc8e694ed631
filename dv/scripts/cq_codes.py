#!/usr/bin/env python3
# Reference code generator
"""Quasi-cyclic CSS reference codes for the decoder tests.

Every code is a two-block construction H_X = [A | B], H_Z = [B^T | A^T] over
16 x 16 circulants, with A and B commuting, so H_X H_Z^T = AB + BA = 0. The
static code (data part of H0 + H1 + H2) is checked over GF(2) with galois and
the script stops on any failure. Its monomials are spread over H0 to H3.
Measurement faults are phenomenological: the identity circulant on measurement
column block 10 + b sits in H0 and H1 of block row b.

Codes written to dv/tests/cases/:

    largest        A = (1 + y^15) I, B block circulant over Z5 plus three
                   extra monomials: 48 circulants per side, rows of 9 and 10
                   entries, H2 present, k = 2
    largest_nomem  the same code with the memory term off (strength 0)
    pheno          group algebra of Z5 x Z16 with 2 + 4 monomials, data in H0
                   only, k = 4
    small          group algebra of Z2 x Z16, 2 block rows, 4 data blocks, k = 8

Priors are the log-likelihood ratio ln((1 - p) / p) of the design error rate
times PRIOR_SCALE (1.5 units per natural-log unit), rounded and limited to
31, so p = 0.003 gives 9. The same value is used for data and measurement
faults (classes 0 and 1). Keep the prior below the largest check message
(15 * 6 / 8 = 11): a variable with a single live check, such as an A column
of a final round, can otherwise never flip without the memory term (at 2
units, prior 12, the memory-off fixed-point failure rate is six times the
float rate, and at 1.5 units still 1.4 times, so only the memory-on code
meets the 1.25 limit).
Normalization is 6 (0.75). The strength table holds g = 2 at every position,
a light memory term (the channel term moves a quarter of the way to the
posterior at each refresh), except in largest_nomem, where it is 0.

The columns of A have weight 2, so every A column forms a degenerate loop of
four faults with two measurement faults in consecutive rounds. Min-sum cannot
break the tie between the two halves of such a loop, and the logical failure
rate grows as p^2. Weight 3 in every column does not fit the 38 data
circulants of the largest configuration in this construction.

Each code gives <code>.json (the entries, observables and settings that the
other scripts read) and <code>.apb (the APB writes that load the shadow bank,
one "AAAA DDDDDDDD" pair in hexadecimal a line). The .apb file does not
request the swap.

The .apb files of these codes end with the soft prior window, the 6-bit
table of cq_common.soft_prior_table() at the code's error rate on both sides.

With --meas-shift the script writes only meas_shift.json and meas_shift.apb:
the largest code with every measurement circulant shifted, by the same amount
in H0 and H1 of a block row (X rows 3, 8, 13, 2 and 7, Z rows 5, 12, 3, 10 and
1), so that the bins of a soft round must be placed by measurement variable.

With --reduced the script writes only the code of the reduced build
(reduced.json and reduced.apb, circulants of 4), described at
reduced_code().

With --random the script instead draws random legal codes at the largest
limits for the slot-time tests, random_01 to random_20 from seeds 1 to 20,
and writes only their .apb files. Each uses A = a(y) I with two monomials on
different couplings, which commutes with any B, and a B of 28 circulants on
random blocks, couplings and shifts, at most six in any block row or block
column. Every side then has 38 data and 10 measurement circulants, 48 in
all, with 8 data and 2 measurement circulants in at least one block row. A
draw is taken again from the same seed when H2 stays empty or k falls
outside 1 to 16. Codes with an even seed keep the reference order. Codes
with an odd seed shuffle the issue order of every row, which the table check
also accepts.

With --memory3 the script writes only the memory-3 codes, as .json and .apb:

    largest_m3     the largest limits with H2 and H3, built from the
                   circuit-level fault model below, k = 2
    row_h3         group algebra of Z5 x Z16 whose data rows hold one H0 and
                   seven H3 entries, rows 0 to 3 with measurement entries
    h3_meas        largest_m3 with measurement entries in H3 only, two a row
                   (its own block unshifted and the next block shifted)
    reduced_m3     the reduced build's code with one entry of each side moved
                   from H2 to H3

In the circuit-level fault model every monomial of A and B has its own gate
layer in a side's extraction circuit (M3_A_TERMS, M3_B_TERMS and M3_B_EXTRAS give each
monomial's layer). Data faults strike before FAULT_LAYER, so a check that
touches the qubit in an earlier layer sees the fault one round late, and the
ancillas of each block row are read out READOUT_LATENCY rounds late. The
coupling of an entry is the sum of the two delays, so one data fault can flip
detectors of its own round and of the round three later. Measurement faults
flip their check in H0 and H1.

Memory-3 codes order their rows as the reference codes do, and then move the
entries of row 0 that share a round and column block with the last row across
a phase barrier (coupling k in row 0 and k + 3 or k - 3 in the last row) to
the end of row 0, so that the first layer of a phase reads them last. The
write-back order is the processors' own.

With --no-h0-row the script writes only largest_m3_no_h0 and reduced_m3_no_h0
(.json and .apb), two memory-3 tables whose X row 0 has no H0 entry. In
largest_m3_no_h0 every coupling of X row 0 of largest_m3 is raised by 2, so
its measurement entries sit in H2 and H3. In reduced_m3_no_h0, X row 0 of
reduced_m3 keeps only its two data entries, in H1 and H3. Raising that row by
2 instead gives a backlog in which processor 0 never reads the new round's X
check row before the retired round's late X capture. Neither change touches
the static code, so the observables stay as they are.

With --post the script writes only largest_post, largest_m3_post and
reduced_post (.json and .apb): the codes largest, largest_m3 and reduced, as
their .json files hold them, with the post-processor enabled at thresholds
4, 8 and 16. Their .apb files add the POST_CFG write (0x10080401) after the
observables. Run it after the codes that it copies.

With --random-memory3 the script writes random_m3_01 to random_m3_20 (.apb
only) from seeds 301 to 320, drawn like the random codes with couplings 0 to
3 for A and B and two couplings per row for the measurement entries. A draw
is taken again when H2 or H3 is empty on a side. Odd numbers shuffle the
issue order.

With --worst, --slot-accepted or --slot-refused the script writes only one
timing table for the slot-time bound of the table check (microarchitecture
specification, Window processor, Worst-case slot time). These are not codes:
H_X H_Z^T is not zero and they have no observables. Each holds the same rows of
10, 10, 10, 10 and 8 entries on both sides, in the issue order given, so that
both phases reach their longest time on the same slot. The rows were found by
searches with a cycle model of the processor schedule, which is not part of
the project.

    slot_worst     the slowest table found before the check bounded the slot
                   time, 336 cycles by the bound, which the check refuses
    slot_accepted  the slowest table found that the check accepts, with a
                   bound of exactly 320 cycles
    slot_refused   slot_accepted with entries 2 and 8 of row 0 exchanged,
                   which puts the bound at 321 cycles

Usage: cq_codes.py [--output DIR] [--reduced | --random | --meas-shift | --memory3 | --no-h0-row
                    | --random-memory3 | --post | --worst | --slot-accepted | --slot-refused]
"""

import argparse
import json
import sys

import galois
import numpy as np

import cq_common as common
from cq_common import (CIRC, DATA_VARS, REG_CIRC_BASE, REG_CODE_DIM, REG_NORM, REG_OBS_BASE, REG_POST_CFG,
                       REG_PRIOR_CLASS, REG_PRIOR_X, REG_PRIOR_Z, REG_SOFT_BASE, REG_STRENGTH_HI, REG_STRENGTH_LO)

DESIGN_RATE = 0.003
NORM = 6
STRENGTH_ON = [2] * common.STRENGTH_ENTRIES
STRENGTH_OFF = [0] * common.STRENGTH_ENTRIES


GF2 = galois.GF(2)


def block_matrix_x(block_rows, a_blocks, b_blocks):
    """X side rows from block maps {(row, col): [(shift, coupling), ...]}."""
    rows = [[] for _ in range(block_rows)]
    for (row, col), terms in a_blocks.items():
        for shift, coupling in terms:
            rows[row].append((coupling, col, shift % CIRC))
    for (row, col), terms in b_blocks.items():
        for shift, coupling in terms:
            rows[row].append((coupling, block_rows + col, shift % CIRC))
    return rows


def block_matrix_z(block_rows, a_blocks, b_blocks):
    """Z side rows [B^T | A^T], each circulant transposed (shift negated)."""
    rows = [[] for _ in range(block_rows)]
    for (row, col), terms in b_blocks.items():
        for shift, coupling in terms:
            rows[col].append((coupling, row, (-shift) % CIRC))
    for (row, col), terms in a_blocks.items():
        for shift, coupling in terms:
            rows[col].append((coupling, block_rows + row, (-shift) % CIRC))
    return rows


def group_algebra(block_rows, terms):
    """Block map of sum x^i y^s (coupling k) over Z_rows x Z16."""
    blocks = {}
    for offset, shift, coupling in terms:
        for row in range(block_rows):
            blocks.setdefault((row, (row + offset) % block_rows), []).append((shift, coupling))
    return blocks


def add_measurement(rows):
    for row, entries in enumerate(rows):
        entries.append((0, common.DATA_BLOCKS + row, 0))
        entries.append((1, common.DATA_BLOCKS + row, 0))
        entries.sort()
    return rows


RANDOM_SEEDS = range(1, 21)
RANDOM_B_CIRCULANTS = 28
RANDOM_LINE_MAX = 6


def draw_blocks(rng, couplings):
    """One draw of A = a(y) I and a sparse B over the given couplings, or None when B cannot be
    placed."""
    block_rows = common.BLOCK_ROWS
    a_couplings = rng.choice(couplings, size=2, replace=False)
    shifts = rng.choice(CIRC, size=2, replace=False)
    a_blocks = {(row, row): [(int(shifts[0]), int(a_couplings[0])), (int(shifts[1]), int(a_couplings[1]))]
                for row in range(block_rows)}

    # Place B on distinct (row, column, coupling) places, at most six in a block row or column
    places = [(row, col, coupling) for row in range(block_rows) for col in range(block_rows)
              for coupling in range(couplings)]
    row_count = [0] * block_rows
    col_count = [0] * block_rows
    b_blocks = {}
    placed = 0
    for index in rng.permutation(len(places)):
        row, col, coupling = places[index]
        if row_count[row] == RANDOM_LINE_MAX or col_count[col] == RANDOM_LINE_MAX:
            continue
        b_blocks.setdefault((row, col), []).append((int(rng.integers(CIRC)), coupling))
        row_count[row] += 1
        col_count[col] += 1
        placed += 1
        if placed == RANDOM_B_CIRCULANTS:
            return block_rows, a_blocks, b_blocks
    return None


def random_blocks(rng):
    """One draw of a random memory-2 code's blocks, or None when B cannot be placed."""
    return draw_blocks(rng, 3)


def largest_blocks():
    a_blocks = {(row, row): [(0, 0), (15, 1)] for row in range(5)}
    b_terms = [(0, 3, 0), (1, 13, 0), (2, 12, 0), (3, 14, 2), (4, 11, 2)]
    b_blocks = group_algebra(5, b_terms)

    # Extra monomials break the row symmetry to reach 38 data circulants; A is scalar, so B stays free
    b_blocks[(4, 2)].append((2, 1))
    b_blocks[(2, 0)].append((12, 1))
    b_blocks[(3, 3)].append((11, 2))
    return 5, a_blocks, b_blocks


def pheno_blocks():
    a_blocks = group_algebra(5, [(1, 14, 0), (4, 2, 0)])
    b_blocks = group_algebra(5, [(2, 0, 0), (3, 11, 0), (4, 4, 0), (1, 9, 0)])
    return 5, a_blocks, b_blocks


def small_blocks():
    a_blocks = group_algebra(2, [(1, 9, 0), (0, 7, 1)])
    b_blocks = group_algebra(2, [(1, 2, 0), (0, 12, 2)])
    return 2, a_blocks, b_blocks


def static_matrix(rows, data_blocks):
    matrix = np.zeros((len(rows) * CIRC, data_blocks * CIRC), dtype=np.uint8)
    for row, entries in enumerate(rows):
        for _, block, shift in entries:
            if block >= data_blocks:
                continue
            for lane in range(CIRC):
                matrix[row * CIRC + lane, block * CIRC + (lane + shift) % CIRC] ^= 1
    return GF2(matrix)


def logical_basis(kernel_of, rowspace_of):
    """Basis of ker(kernel_of) modulo rowspace(rowspace_of)."""
    kernel = kernel_of.null_space()
    basis = rowspace_of.row_space()
    rank = basis.shape[0]
    logicals = []
    for vector in kernel:
        trial = np.vstack([basis, vector[np.newaxis, :]])
        if np.linalg.matrix_rank(trial) > rank:
            basis = trial
            rank += 1
            logicals.append(vector)
    return GF2(np.array(logicals)) if logicals else GF2(np.zeros((0, kernel_of.shape[1]), dtype=np.uint8))


def barrier_shared(rows):
    """Keys (k, c) of row 0 that share a round and column block with the last row across a barrier.

    A first layer at check position q meets the last layers of its neighbours at positions
    q - SPAN and q + SPAN, so its entry (k, c) shares a word with their entry (k + SPAN, c)
    or (k - SPAN, c).
    """
    last = {(coupling, block) for coupling, block, _ in rows[-1]}
    shared = set()
    for coupling, block, _ in rows[0]:
        if (coupling + common.SPAN, block) in last or (coupling - common.SPAN, block) in last:
            shared.add((coupling, block))
    return shared


def reference_order(rows):
    """Rows in ascending (k, c), with the entries of row 0 shared across a barrier moved last."""
    ordered = [sorted(entries) for entries in rows]
    if len(rows) > 1:
        shared = barrier_shared(rows)
        ordered[0] = ([entry for entry in ordered[0] if tuple(entry[:2]) not in shared]
                      + [entry for entry in ordered[0] if tuple(entry[:2]) in shared])
    return ordered


def check_limits(name, rows, data_blocks, meas_blocks, sorted_rows=True):
    """Fail on any entry list that the hardware table check would refuse."""
    total = sum(len(entries) for entries in rows)
    if total > common.SIDE_CIRC_MAX:
        sys.exit("{}: {} circulants on one side".format(name, total))
    expected = reference_order([[tuple(entry) for entry in entries] for entries in rows])
    for row, entries in enumerate(rows):
        keys = [(coupling, block) for coupling, block, _ in entries]
        in_order = [tuple(entry) for entry in entries] == expected[row]
        if len(entries) > common.LAYER_MAX or len(set(keys)) != len(keys) or (sorted_rows and not in_order):
            sys.exit("{}: block row {} breaks the row rules: {}".format(name, row, entries))
        for coupling, block, shift in entries:
            in_data = block < data_blocks
            in_meas = common.DATA_BLOCKS <= block < common.DATA_BLOCKS + meas_blocks
            if coupling > common.MEMORY or not 0 <= shift < CIRC or not (in_data or in_meas):
                sys.exit("{}: bad entry {} in block row {}".format(name, (coupling, block, shift), row))
    return total


def build_code(name, builder, strength, title, shuffle=None, strict=True):
    block_rows, a_blocks, b_blocks = builder()
    rows_x = add_measurement(block_matrix_x(block_rows, a_blocks, b_blocks))
    rows_z = add_measurement(block_matrix_z(block_rows, a_blocks, b_blocks))
    return build_rows(name, block_rows, rows_x, rows_z, strength, title, shuffle, strict)


def build_rows(name, block_rows, rows_x, rows_z, strength, title, shuffle=None, strict=True):
    """Check the rows of both sides with galois, find the observables and return the code."""
    data_blocks = 2 * block_rows
    meas_blocks = block_rows
    print("code {}: {} block rows, {} data and {} measurement column blocks".format(
        name, block_rows, data_blocks, meas_blocks))

    # Shuffle the issue order when asked. Each row also draws one unused permutation, so that
    # the shuffled random codes keep the draws that they were first written with.
    if shuffle is not None:
        for rows in (rows_x, rows_z):
            for entries in rows:
                shuffle.shuffle(entries)
                shuffle.permutation(len(entries))

    # Check the table limits
    totals = [check_limits(name, rows, data_blocks, meas_blocks, shuffle is None) for rows in (rows_x, rows_z)]

    # Check H_X H_Z^T = 0 over GF(2)
    static_x = static_matrix(rows_x, data_blocks)
    static_z = static_matrix(rows_z, data_blocks)
    product = static_x @ static_z.T
    if np.count_nonzero(product):
        sys.exit("{}: H_X H_Z^T has {} nonzero entries, not a CSS code".format(name, np.count_nonzero(product)))
    rank_x = np.linalg.matrix_rank(static_x)
    rank_z = np.linalg.matrix_rank(static_z)
    used_vars = data_blocks * CIRC
    dimension = used_vars - rank_x - rank_z
    print("  galois: H_X H_Z^T = 0 over GF(2), rank H_X {}, rank H_Z {}, k = {}".format(rank_x, rank_z, dimension))

    # Find logical operators for both sides
    obs_x = logical_basis(static_z, static_x)
    obs_z = logical_basis(static_x, static_z)
    if obs_x.shape[0] != dimension or obs_z.shape[0] != dimension:
        sys.exit("{}: logical basis sizes {} and {} differ from k = {}".format(
            name, obs_x.shape[0], obs_z.shape[0], dimension))
    if dimension == 0 or dimension > common.NUM_OBS:
        if not strict:
            print("  k = {} does not fit the observable table, drawing again".format(dimension))
            return None
        sys.exit("{}: k = {} does not fit the observable table".format(name, dimension))
    if np.count_nonzero(static_x @ obs_z.T) or np.count_nonzero(static_z @ obs_x.T):
        sys.exit("{}: a logical operator fails its own checks".format(name))
    pairing = obs_x @ obs_z.T
    print("  logical pairing matrix rank {} of {}".format(np.linalg.matrix_rank(pairing), dimension))

    per_row = []
    for rows in (rows_x, rows_z):
        per_row.append([(sum(1 for _, b, _ in entries if b < data_blocks),
                         sum(1 for _, b, _ in entries if b >= common.DATA_BLOCKS)) for entries in rows])
    h2_count = sum(1 for rows in (rows_x, rows_z) for entries in rows for entry in entries if entry[0] == 2)
    h3_count = sum(1 for rows in (rows_x, rows_z) for entries in rows for entry in entries if entry[0] == 3)
    print("  circulants per side {}, data and measurement per row X {} Z {}, H2 entries {}{}".format(
        totals, per_row[0], per_row[1], h2_count, ", H3 entries {}".format(h3_count) if h3_count else ""))

    prior_class = [0] * data_blocks + [0] * (common.DATA_BLOCKS - data_blocks) + [1] * common.MEAS_BLOCKS
    pad = np.zeros(DATA_VARS - used_vars, dtype=np.uint8)
    code = {
        "name": name,
        "generated_by": "dv/scripts/cq_codes.py, do not edit",
        "title": title,
        "error_rate": DESIGN_RATE,
        "prior_scale": common.PRIOR_SCALE,
        "block_rows": block_rows,
        "data_blocks": data_blocks,
        "meas_blocks": meas_blocks,
        **setting_fields(strength, prior_class),
        "observables": dimension,
        "circulants_per_side": totals,
        **row_fields(rows_x, rows_z),
        **observable_fields(obs_x, obs_z, pad, 40),
    }
    return code


def setting_fields(strength, prior_class):
    """Register settings of a code file, with the priors of the design error rate."""
    prior = common.quantized_prior(DESIGN_RATE)
    return {
        "norm": NORM,
        "strength": strength,
        "prior_class": prior_class,
        "prior_x": [prior, prior, 0, 0],
        "prior_z": [prior, prior, 0, 0],
    }


def row_fields(rows_x, rows_z):
    return {
        "rows_x": [[list(entry) for entry in entries] for entries in rows_x],
        "rows_z": [[list(entry) for entry in entries] for entries in rows_z],
    }


def observable_fields(obs_x, obs_z, pad, digits):
    """Observable rows as hexadecimal strings, padded to the data variables of the build."""
    return {
        "obs_{}".format(name): [common.to_hex(np.concatenate([np.asarray(row, dtype=np.uint8), pad]), digits)
                                for row in rows]
        for name, rows in (("x", obs_x), ("z", obs_z))
    }


def signed_field(value, width):
    return value & ((1 << width) - 1)


def register_writes(code):
    writes = []
    code_dim = (code["block_rows"] | (code["data_blocks"] << 8) | (code["meas_blocks"] << 16)
                | (code["observables"] << 24))
    writes.append((REG_CODE_DIM, code_dim, "code dimensions"))
    writes.append((REG_NORM, code["norm"], "normalization {}/8".format(code["norm"])))
    prior_class = 0
    for block, value in enumerate(code["prior_class"]):
        prior_class |= value << (2 * block)
    writes.append((REG_PRIOR_CLASS, prior_class, "prior class per column block"))
    for address, key in ((REG_PRIOR_X, "prior_x"), (REG_PRIOR_Z, "prior_z")):
        word = 0
        for index, value in enumerate(code[key]):
            word |= signed_field(value, 6) << (8 * index)
        writes.append((address, word, "{} class values {}".format(key, code[key])))
    for address, first in ((REG_STRENGTH_LO, 0), (REG_STRENGTH_HI, 8)):
        word = 0
        for index in range(8):
            word |= signed_field(code["strength"][first + index], 4) << (4 * index)
        writes.append((address, word, "strength {}..{}".format(first, first + 7)))

    # Write every used table slot so that entries of an earlier code are cleared
    for side, key in enumerate(("rows_x", "rows_z")):
        for row in range(common.BLOCK_ROWS):
            entries = code[key][row] if row < code["block_rows"] else []
            for index in range(common.LAYER_MAX):
                word_index = (side * 8 + row) * 16 + index
                if index < len(entries):
                    coupling, block, shift = entries[index]
                    data = shift | (block << 4) | (coupling << 8) | (1 << 31)
                else:
                    data = 0
                note = "{} block row {}".format(common.SIDE_NAMES[side], row)
                writes.append((REG_CIRC_BASE + 4 * word_index, data, note))
    for side, key in enumerate(("obs_x", "obs_z")):
        for obs in range(common.NUM_OBS):
            value = int(code[key][obs], 16) if obs < len(code[key]) else 0
            for word in range(5):
                word_index = (side * 16 + obs) * 8 + word
                data = (value >> (32 * word)) & 0xFFFFFFFF
                writes.append((REG_OBS_BASE + 4 * word_index, data,
                               "{} observable {}".format(common.SIDE_NAMES[side], obs)))
    if "post" in code:
        post = code["post"]
        word = int(post["enable"])
        for index, threshold in enumerate(post["thresholds"]):
            word |= threshold << (8 + 8 * index)
        writes.append((REG_POST_CFG, word, "post-processor enable and thresholds {}".format(post["thresholds"])))
    return writes


def soft_prior_writes(code):
    """Soft prior window words for the code's error rate, the same table on both sides."""
    table = common.soft_prior_table(code["error_rate"])
    writes = []
    for side in range(common.NUM_SIDES):
        note = "{} soft prior per bin {}".format(common.SIDE_NAMES[side], table)
        for level, value in enumerate(table):
            writes.append((REG_SOFT_BASE + 4 * (side * common.SOFT_BINS + level), signed_field(value, 6), note))
    return writes


MEAS_SHIFTS = ([3, 8, 13, 2, 7], [5, 12, 3, 10, 1])


def meas_shift_code(output):
    """Write the largest code with shifted measurement circulants."""
    code = build_code("meas_shift", largest_blocks, STRENGTH_ON,
                      "largest configuration with shifted measurement circulants, memory term g = 2")
    for key, shifts in zip(("rows_x", "rows_z"), MEAS_SHIFTS):
        for row, entries in enumerate(code[key]):
            for entry in entries:
                if entry[1] >= common.DATA_BLOCKS:
                    entry[2] = shifts[row]
        check_limits(code["name"], code[key], code["data_blocks"], code["meas_blocks"])
    print("  measurement shifts X {} Z {}".format(*MEAS_SHIFTS))
    code["generated_by"] = "dv/scripts/cq_codes.py --meas-shift, do not edit"
    check_largest(code)
    write_files(code, output, "python3 dv/scripts/cq_codes.py --meas-shift")


def write_table(code, output, command):
    apb_path = output / "{}.apb".format(code["name"])
    with open(apb_path, "w") as handle:
        handle.write("# Generated by {}, do not edit\n".format(command))
        handle.write("# {}\n".format(code["title"]))
        handle.write("# format: address data, both hexadecimal, one APB write a line\n")
        previous_group = None
        for address, data, group in register_writes(code):
            if group != previous_group:
                handle.write("# {}\n".format(group))
                previous_group = group
            handle.write("{:04X} {:08X}\n".format(address, data))
    print("  wrote {}".format(apb_path))


def check_largest(code):
    """Stop unless a code sits at the limits of the largest configuration."""
    for key in ("rows_x", "rows_z"):
        rows = code[key]
        full = [row for row in rows
                if sum(1 for e in row if e[1] < 10) == 8 and sum(1 for e in row if e[1] >= 10) == 2]
        if sum(len(row) for row in rows) != common.SIDE_CIRC_MAX or not full:
            sys.exit("{}: not at the limits on side {}".format(code["name"], key))
        if not any(e[0] == 2 for row in rows for e in row):
            sys.exit("{}: H2 is empty on side {}".format(code["name"], key))


def random_codes(output):
    """Draw, check and write the random codes at the largest limits."""
    for seed in RANDOM_SEEDS:
        name = "random_{:02d}".format(seed)
        rng = np.random.default_rng(seed)
        order = "reference order" if seed % 2 == 0 else "shuffled issue order"
        for attempt in range(100):
            blocks = random_blocks(rng)
            if blocks is None or not any(term[1] == 2 for terms in blocks[2].values() for term in terms):
                continue
            code = build_code(name, lambda: blocks, STRENGTH_ON,
                              "random code from seed {}, draw {}, largest limits, {}".format(seed, attempt, order),
                              shuffle=rng if seed % 2 else None, strict=False)
            if code is not None:
                break
        else:
            sys.exit("{}: no legal draw in 100 attempts".format(name))
        check_largest(code)
        write_table(code, output, "python3 dv/scripts/cq_codes.py --random")
    print("all random codes pass")


# Circuit-level fault model of the memory-3 codes. Each monomial of A and B has its own gate layer
# in a side's extraction circuit, and a data fault strikes between layers 3 and 4, so the checks
# that touch the qubit in layers 0 to 3 see it one round late. The ancillas of a block row are read
# out READOUT_LATENCY rounds after their round, which delays every detector of that row.
FAULT_LAYER = 4
READOUT_LATENCY = ([0, 2, 1, 0, 2], [1, 0, 2, 2, 0])
M3_A_TERMS = [(0, 4), (15, 0)]
M3_B_TERMS = [(0, 3, 5), (1, 13, 1), (2, 12, 6), (3, 14, 2), (4, 11, 7)]
M3_B_EXTRAS = [((4, 2), 2, 8), ((2, 0), 12, 9), ((3, 3), 11, 3)]


def delay(side, row, layer):
    return READOUT_LATENCY[side][row] + int(layer < FAULT_LAYER)


def circuit_rows():
    """Rows of both sides of largest_m3, each entry's coupling the delay of its detector."""
    block_rows = common.BLOCK_ROWS
    a_blocks = {(row, row): [(shift, layer) for shift, layer in M3_A_TERMS] for row in range(block_rows)}
    b_blocks = {}
    for offset, shift, layer in M3_B_TERMS:
        for row in range(block_rows):
            b_blocks.setdefault((row, (row + offset) % block_rows), []).append((shift, layer))
    for place, shift, layer in M3_B_EXTRAS:
        b_blocks[place].append((shift, layer))

    # Place X rows [A | B] and Z rows [B^T | A^T], each monomial at its row's delay
    rows_x = [[] for _ in range(block_rows)]
    rows_z = [[] for _ in range(block_rows)]
    for first, blocks in ((0, a_blocks), (block_rows, b_blocks)):
        for (row, col), terms in blocks.items():
            for shift, layer in terms:
                rows_x[row].append((delay(0, row, layer), first + col, shift % CIRC))
    for first, blocks in ((0, b_blocks), (block_rows, a_blocks)):
        for (row, col), terms in blocks.items():
            for shift, layer in terms:
                rows_z[col].append((delay(1, col, layer), first + row, (-shift) % CIRC))

    # Measurement faults flip their check in the record round and the next
    for rows in (rows_x, rows_z):
        for row, entries in enumerate(rows):
            entries += [(0, common.DATA_BLOCKS + row, 0), (1, common.DATA_BLOCKS + row, 0)]
    return block_rows, reference_order(rows_x), reference_order(rows_z)


H3_MEAS_SHIFTS = ([0, 5, 9, 14, 3], [7, 0, 12, 2, 10])


def h3_meas_rows():
    """largest_m3 with each row's measurement entries in H3 only, on its own block and the next."""
    block_rows, rows_x, rows_z = circuit_rows()
    for rows, shifts in zip((rows_x, rows_z), H3_MEAS_SHIFTS):
        for row, entries in enumerate(rows):
            entries[:] = [entry for entry in entries if entry[1] < common.DATA_BLOCKS]
            entries += [(3, common.DATA_BLOCKS + row, 0),
                        (3, common.DATA_BLOCKS + (row + 1) % block_rows, shifts[row])]
    return block_rows, reference_order(rows_x), reference_order(rows_z)


ROW_H3_SEED = 33
ROW_H3_MEAS_ROWS = 4


def row_h3_rows(rng):
    """Group-algebra rows with one H0 and seven H3 data entries each, or None when k is out of range.

    A = y^a0 (H0) + y^a1 + x y^a2 + x^2 y^a3 and B is four monomials x^i y^bi on four of the five
    block offsets, all but the first in H3. Both vanish at x = y = 1, so the code keeps logical
    qubits. Rows 0 to 3 carry the measurement entries, row 4 none, which keeps 48 circulants a side.
    """
    block_rows = common.BLOCK_ROWS
    shifts = rng.choice(CIRC, size=2, replace=False).tolist() + rng.integers(CIRC, size=6).tolist()
    offsets = sorted(rng.choice(block_rows, size=4, replace=False).tolist())
    a_blocks = group_algebra(block_rows, [(0, shifts[0], 0), (0, shifts[1], 3), (1, shifts[2], 3), (2, shifts[3], 3)])
    b_blocks = group_algebra(block_rows, [(offset, shifts[4 + index], 3) for index, offset in enumerate(offsets)])
    rows_x = block_matrix_x(block_rows, a_blocks, b_blocks)
    rows_z = block_matrix_z(block_rows, a_blocks, b_blocks)
    for rows in (rows_x, rows_z):
        for row in range(ROW_H3_MEAS_ROWS):
            rows[row] += [(0, common.DATA_BLOCKS + row, 0), (1, common.DATA_BLOCKS + row, 0)]
    static_x = static_matrix(rows_x, 2 * block_rows)
    static_z = static_matrix(rows_z, 2 * block_rows)
    dimension = 2 * block_rows * CIRC - np.linalg.matrix_rank(static_x) - np.linalg.matrix_rank(static_z)
    if not 1 <= dimension <= common.NUM_OBS:
        return None
    return block_rows, reference_order(rows_x), reference_order(rows_z)


def check_memory3(code):
    """Stop unless both sides of a memory-3 code hold an H3 entry."""
    for key in ("rows_x", "rows_z"):
        if not any(entry[0] == 3 for entries in code[key] for entry in entries):
            sys.exit("{}: H3 is empty on side {}".format(code["name"], key))


def check_row_h3(code):
    """Stop unless every row of row_h3 has one H0 and seven H3 data entries."""
    for key in ("rows_x", "rows_z"):
        for row, entries in enumerate(code[key]):
            couplings = sorted(entry[0] for entry in entries if entry[1] < common.DATA_BLOCKS)
            if couplings != [0] + [3] * 7:
                sys.exit("row_h3: {} row {} has data couplings {}".format(key, row, couplings))


def long_delays(code):
    """Data columns of a side whose detectors are 0 and 3 rounds after the fault."""
    found = []
    for side, key in enumerate(("rows_x", "rows_z")):
        seen = {}
        for entries in code[key]:
            for coupling, block, _ in entries:
                if block < common.DATA_BLOCKS:
                    seen.setdefault(block, set()).add(coupling)
        found.append(sorted(block for block, couplings in seen.items() if {0, 3} <= couplings))
    return found


def memory3_codes(output):
    """Build, check and write largest_m3, row_h3, h3_meas and reduced_m3."""
    command = "python3 dv/scripts/cq_codes.py --memory3"
    block_rows, rows_x, rows_z = circuit_rows()
    largest = build_rows("largest_m3", block_rows, rows_x, rows_z, STRENGTH_ON,
                         "largest configuration from the circuit-level fault model, memory 3, memory term g = 2")
    print("  readout latency X {} Z {}, data faults before gate layer {}".format(
        READOUT_LATENCY[0], READOUT_LATENCY[1], FAULT_LAYER))
    print("  column blocks with detectors 0 and 3 rounds after a fault: X {} Z {}".format(*long_delays(largest)))
    check_largest(largest)
    check_memory3(largest)

    # Draw the row_h3 shifts until the code keeps logical qubits that fit the table
    rng = np.random.default_rng(ROW_H3_SEED)
    for attempt in range(100):
        drawn = row_h3_rows(rng)
        if drawn is not None:
            break
    else:
        sys.exit("row_h3: no draw in 100 attempts")
    row_h3 = build_rows("row_h3", drawn[0], drawn[1], drawn[2], STRENGTH_ON,
                        "rows of one H0 and seven H3 data entries, seed {}, draw {}".format(ROW_H3_SEED, attempt))
    check_row_h3(row_h3)

    block_rows, rows_x, rows_z = h3_meas_rows()
    h3_meas = build_rows("h3_meas", block_rows, rows_x, rows_z, STRENGTH_ON,
                         "largest_m3 with measurement entries in H3 only, memory term g = 2")
    check_largest(h3_meas)
    check_memory3(h3_meas)

    for code in (largest, row_h3, h3_meas):
        code["generated_by"] = "dv/scripts/cq_codes.py --memory3, do not edit"
        write_files(code, output, command)
    write_reduced(output, memory3=True)
    print("all memory-3 codes pass")


POST_SETTINGS = {"enable": 1, "thresholds": [4, 8, 16]}


def post_codes(output):
    """Write largest_post, largest_m3_post and reduced_post from the .json files of their codes."""
    command = "python3 dv/scripts/cq_codes.py --post"
    for base in ("largest", "largest_m3", "reduced"):
        with open(output / "{}.json".format(base)) as handle:
            code = json.load(handle)
        code["name"] = "{}_post".format(base)
        code["title"] = "{}, post-processor on at thresholds {}".format(code["title"], POST_SETTINGS["thresholds"])
        code["generated_by"] = "dv/scripts/cq_codes.py --post, do not edit"
        code["post"] = dict(POST_SETTINGS)
        print("code {}: {} with the post-processor on".format(code["name"], base))
        if base == "reduced":
            write_reduced_files(code, output)
        else:
            write_files(code, output, command)


NO_H0_LIFT = 2


def lift_couplings(entries, by):
    return [(coupling + by, block, shift) for coupling, block, shift in entries]


def check_no_h0_row(code):
    """Stop unless X row 0 has entries and none of them in H0."""
    couplings = [entry[0] for entry in code["rows_x"][0]]
    if not couplings or min(couplings) == 0:
        sys.exit("{}: X row 0 has couplings {}".format(code["name"], couplings))


def no_h0_codes(output):
    """Build, check and write largest_m3_no_h0 and reduced_m3_no_h0."""
    command = "python3 dv/scripts/cq_codes.py --no-h0-row"
    block_rows, rows_x, rows_z = circuit_rows()
    rows_x[0] = lift_couplings(rows_x[0], NO_H0_LIFT)
    code = build_rows("largest_m3_no_h0", block_rows, reference_order(rows_x), rows_z, STRENGTH_ON,
                      "largest_m3 with X row 0 moved {} couplings later, no H0 entry in X row 0".format(NO_H0_LIFT))
    check_largest(code)
    check_memory3(code)
    check_no_h0_row(code)
    code["generated_by"] = "dv/scripts/cq_codes.py --no-h0-row, do not edit"
    write_files(code, output, command)
    reduced = write_reduced(output, memory3=True, no_h0=True)
    check_no_h0_row(reduced)
    print("both tables without H0 in X row 0 pass")


RANDOM_M3_SEEDS = range(301, 321)


def random_m3_rows(rng):
    """One draw of a random memory-3 code at the largest limits, or None to draw again."""
    drawn = draw_blocks(rng, common.COUPLINGS)
    if drawn is None:
        return None
    block_rows, a_blocks, b_blocks = drawn

    # Give the measurement entries of every row two couplings of their own
    rows_x = block_matrix_x(block_rows, a_blocks, b_blocks)
    rows_z = block_matrix_z(block_rows, a_blocks, b_blocks)
    for rows in (rows_x, rows_z):
        for row, entries in enumerate(rows):
            for coupling in rng.choice(common.COUPLINGS, size=2, replace=False):
                entries.append((int(coupling), common.DATA_BLOCKS + row, 0))
    for rows in (rows_x, rows_z):
        used = {entry[0] for entries in rows for entry in entries}
        if not {2, 3} <= used:
            return None
    return block_rows, reference_order(rows_x), reference_order(rows_z)


def random_m3_codes(output):
    """Draw, check and write random_m3_01 to random_m3_20."""
    for number, seed in enumerate(RANDOM_M3_SEEDS, start=1):
        name = "random_m3_{:02d}".format(number)
        rng = np.random.default_rng(seed)
        order = "reference order" if number % 2 == 0 else "shuffled issue order"
        for attempt in range(100):
            drawn = random_m3_rows(rng)
            if drawn is None:
                continue
            code = build_rows(name, drawn[0], drawn[1], drawn[2], STRENGTH_ON,
                              "random memory-3 code from seed {}, draw {}, largest limits, {}".format(
                                  seed, attempt, order),
                              shuffle=rng if number % 2 else None, strict=False)
            if code is not None:
                break
        else:
            sys.exit("{}: no legal draw in 100 attempts".format(name))
        check_largest(code)
        check_memory3(code)
        write_table(code, output, "python3 dv/scripts/cq_codes.py --random-memory3")
    print("all random memory-3 codes pass")


MIXED_SEEDS = range(1013, 1021)
MIXED_ROW_MAX = 10


def mixed_blocks(rng):
    """One draw of a code with rows of 1 to 10 entries.

    H_X = [A | B] and H_Z = [B^T | A^T] with A = diag(a_i). Rows of one group share a_i, and
    B has blocks only inside a group, so AB = BA. The group of a single monomial gives rows
    down to one entry. The group of two monomials on different couplings is not invertible,
    and it carries the logical qubits. Each row has the two measurement entries or none.
    """
    block_rows = int(rng.integers(1, common.BLOCK_ROWS + 1))
    couplings = rng.choice(3, size=3, replace=False)
    shifts = rng.choice(CIRC, size=3, replace=False)
    polynomial = {0: [(int(shifts[0]), int(couplings[0]))],
                  1: [(int(shifts[1]), int(couplings[1])), (int(shifts[2]), int(couplings[2]))]}
    group = [int(rng.integers(2)) for _ in range(block_rows)]
    group[int(rng.integers(block_rows))] = 1
    a_blocks = {(row, row): list(polynomial[group[row]]) for row in range(block_rows)}

    # Draw the X row weights and the measurement entries of both sides
    meas_x = [2 * int(rng.integers(2)) for _ in range(block_rows)]
    meas_z = [2 * int(rng.integers(2)) for _ in range(block_rows)]
    a_weight = [len(polynomial[group[row]]) for row in range(block_rows)]
    wanted = []
    for row in range(block_rows):
        places = 3 * group.count(group[row])
        weight = int(rng.integers(a_weight[row], min(MIXED_ROW_MAX, a_weight[row] + places + 2) + 1))
        if weight - a_weight[row] < meas_x[row]:
            meas_x[row] = 0
        wanted.append(weight - a_weight[row] - meas_x[row])

    # Place B monomials on blocks of the same group, and stop a row short where a Z row is full
    b_blocks = {}
    column_count = [a_weight[col] + meas_z[col] for col in range(block_rows)]
    for row in range(block_rows):
        places = [(col, coupling) for col in range(block_rows) if group[col] == group[row]
                  for coupling in range(3)]
        placed = 0
        for index in rng.permutation(len(places)):
            if placed == wanted[row]:
                break
            col, coupling = places[index]
            if column_count[col] == MIXED_ROW_MAX:
                continue
            b_blocks.setdefault((row, col), []).append((int(rng.integers(CIRC)), coupling))
            column_count[col] += 1
            placed += 1
    return block_rows, a_blocks, b_blocks, meas_x, meas_z


def mixed_code(name, rng, title):
    """Build and check one mixed-row code, or return None to draw again."""
    block_rows, a_blocks, b_blocks, meas_x, meas_z = mixed_blocks(rng)
    data_blocks = 2 * block_rows
    rows_x = block_matrix_x(block_rows, a_blocks, b_blocks)
    rows_z = block_matrix_z(block_rows, a_blocks, b_blocks)
    for rows, meas in ((rows_x, meas_x), (rows_z, meas_z)):
        for row, entries in enumerate(rows):
            if meas[row]:
                entries += [(0, common.DATA_BLOCKS + row, 0), (1, common.DATA_BLOCKS + row, 0)]
            entries.sort()
    weights = [[len(entries) for entries in rows] for rows in (rows_x, rows_z)]
    if max(sum(side) for side in weights) > common.SIDE_CIRC_MAX:
        return None
    totals = [check_limits(name, rows, data_blocks, block_rows) for rows in (rows_x, rows_z)]

    # Check H_X H_Z^T = 0 over GF(2) and find the logical operators
    static_x = static_matrix(rows_x, data_blocks)
    static_z = static_matrix(rows_z, data_blocks)
    if np.count_nonzero(static_x @ static_z.T):
        sys.exit("{}: H_X H_Z^T is not zero".format(name))
    dimension = data_blocks * CIRC - np.linalg.matrix_rank(static_x) - np.linalg.matrix_rank(static_z)
    if not 1 <= dimension <= common.NUM_OBS:
        return None
    obs_x = logical_basis(static_z, static_x)
    obs_z = logical_basis(static_x, static_z)
    if obs_x.shape[0] != dimension or obs_z.shape[0] != dimension:
        sys.exit("{}: logical bases of {} and {} for k = {}".format(name, obs_x.shape[0], obs_z.shape[0], dimension))
    if np.count_nonzero(static_x @ obs_z.T) or np.count_nonzero(static_z @ obs_x.T):
        sys.exit("{}: a logical operator fails its own checks".format(name))
    print("code {}: {} block rows, k = {}, circulants per side {}, row weights X {} Z {}".format(
        name, block_rows, dimension, totals, weights[0], weights[1]))
    print("  galois: H_X H_Z^T = 0 over GF(2)")

    pad = np.zeros(DATA_VARS - data_blocks * CIRC, dtype=np.uint8)
    return {
        "name": name,
        "title": "{}, row weights X {} Z {}".format(title, weights[0], weights[1]),
        "block_rows": block_rows,
        "data_blocks": data_blocks,
        "meas_blocks": block_rows,
        **setting_fields(STRENGTH_ON, [0] * common.DATA_BLOCKS + [1] * common.MEAS_BLOCKS),
        "observables": int(dimension),
        **row_fields(rows_x, rows_z),
        **observable_fields(obs_x, obs_z, pad, 40),
    }


def mixed_codes(output):
    """Draw, check and write the mixed-row codes, mixed_01 to mixed_08."""
    seen = set()
    for index, seed in enumerate(MIXED_SEEDS, start=1):
        name = "mixed_{:02d}".format(index)
        rng = np.random.default_rng(seed)
        for attempt in range(1000):
            code = mixed_code(name, rng, "mixed-row code from seed {}, draw {}".format(seed, attempt))
            if code is not None:
                break
        else:
            sys.exit("{}: no legal draw in 1000 attempts".format(name))
        seen.update(len(entries) for key in ("rows_x", "rows_z") for entries in code[key])
        write_table(code, output, "python3 dv/scripts/cq_codes.py --mixed-rows")

    # Stop unless every row weight from 1 to 10 occurs in the set
    missing = sorted(set(range(1, MIXED_ROW_MAX + 1)) - seen)
    if missing:
        sys.exit("mixed codes: no row of {} entries".format(missing))
    print("all mixed-row codes pass, row weights 1 to {} present".format(MIXED_ROW_MAX))


# Rows of the slot-time tables as (coupling, column block), in issue order
WORST_ROWS = [
    [(1, 13), (0, 11), (1, 5), (2, 13), (1, 2), (0, 1), (2, 9), (1, 12), (2, 7), (0, 0)],
    [(1, 13), (0, 13), (1, 3), (2, 6), (0, 14), (2, 7), (0, 5), (0, 0), (2, 13), (0, 3)],
    [(1, 7), (1, 11), (0, 6), (1, 12), (2, 2), (2, 7), (1, 4), (0, 9), (1, 1), (2, 3)],
    [(1, 7), (1, 5), (1, 6), (1, 12), (2, 0), (1, 4), (1, 9), (2, 7), (1, 14), (1, 10)],
    [(0, 14), (1, 14), (0, 10), (1, 11), (0, 3), (1, 6), (0, 5), (0, 2)],
]

ACCEPTED_ROWS = [
    [(2, 13), (2, 0), (1, 0), (0, 9), (2, 10), (2, 8), (2, 11), (0, 11), (1, 13), (0, 2)],
    [(1, 11), (0, 12), (1, 9), (2, 1), (2, 11), (1, 10), (0, 11), (1, 5), (0, 0), (0, 2)],
    [(1, 14), (0, 7), (1, 3), (0, 3), (2, 14), (0, 10), (1, 1), (1, 6), (2, 2), (1, 12)],
    [(1, 14), (0, 13), (2, 14), (2, 6), (2, 8), (2, 0), (1, 13), (2, 5), (2, 13), (0, 7)],
    [(0, 12), (0, 9), (2, 5), (0, 8), (0, 7), (1, 8), (2, 10), (1, 14)],
]


# Tables of the design review (U1 and U2), as rows of side X and rows of side Z
def blocks(coupling, first, last):
    return [(coupling, block) for block in range(first, last + 1)]


REVIEW_LAYERS_ROWS = [blocks(0, 0, 9), blocks(0, 0, 2), blocks(0, 0, 0), blocks(0, 0, 9), blocks(0, 0, 9)]
REVIEW_SHARED_X = [blocks(0, 0, 9), blocks(1, 0, 9), blocks(2, 0, 9), blocks(0, 0, 9), blocks(1, 0, 7)]
REVIEW_SHARED_Z = [blocks(2, 0, 9), blocks(0, 0, 9), blocks(2, 0, 9), blocks(0, 0, 9),
                   [(0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1), (0, 2), (1, 2)]]


def refused_rows():
    """The accepted rows with entries 2 and 8 of row 0 exchanged."""
    rows = [list(entries) for entries in ACCEPTED_ROWS]
    rows[0][2], rows[0][8] = rows[0][8], rows[0][2]
    return rows


SLOT_TABLES = {
    "slot_worst": ("worst", lambda: WORST_ROWS, "slowest table found before the slot-time bound, refused"),
    "slot_accepted": ("slot-accepted", lambda: ACCEPTED_ROWS, "slowest table found that the check accepts"),
    "slot_refused": ("slot-refused", refused_rows, "accepted table with two entries exchanged, bound 321"),
    "slot_review_layers": ("review-layers", lambda: (REVIEW_LAYERS_ROWS, REVIEW_LAYERS_ROWS),
                           "coupling 0 only, a layer of one entry two after a layer of three"),
    "slot_review_shared": ("review-shared", lambda: (REVIEW_SHARED_X, REVIEW_SHARED_Z),
                           "every word shared between rows, X and Z apart"),
}


def slot_table(name, output):
    """Write one slot-time table of SLOT_TABLES."""
    option, rows_of, description = SLOT_TABLES[name]
    table_rows = rows_of()
    rows_x_of, rows_z_of = table_rows if isinstance(table_rows, tuple) else (table_rows, table_rows)
    rows_x = [[(coupling, block, 0) for coupling, block in entries] for entries in rows_x_of]
    rows_z = [[(coupling, block, 0) for coupling, block in entries] for entries in rows_z_of]

    # Give every entry a shift of its own, so that the syndromes mix
    for rows in (rows_x, rows_z):
        for row, entries in enumerate(rows):
            for index, (coupling, block, _) in enumerate(entries):
                entries[index] = (coupling, block, (3 * row + 5 * index + coupling) % CIRC)
    data_blocks = common.DATA_BLOCKS
    meas_blocks = common.MEAS_BLOCKS
    totals = [check_limits(name, rows, data_blocks, meas_blocks, False) for rows in (rows_x, rows_z)]
    # The review tables need not fill both sides
    if not name.startswith("slot_review") and totals != [common.SIDE_CIRC_MAX, common.SIDE_CIRC_MAX]:
        sys.exit("{}: {} circulants a side, not {}".format(name, totals, common.SIDE_CIRC_MAX))
    code = {
        "name": name,
        "title": "{}, rows of {} and {} entries, not a code".format(
            description, [len(entries) for entries in rows_x], [len(entries) for entries in rows_z]),
        "block_rows": common.BLOCK_ROWS,
        "data_blocks": data_blocks,
        "meas_blocks": meas_blocks,
        **setting_fields(STRENGTH_ON, [0] * data_blocks + [1] * meas_blocks),
        "observables": 0,
        **row_fields(rows_x, rows_z),
        "obs_x": [],
        "obs_z": [],
    }
    print("table {}: circulants per side {}".format(name, totals))
    write_table(code, output, "python3 dv/scripts/cq_codes.py --{}".format(option))


def write_files(code, output, command="python3 dv/scripts/cq_codes.py"):
    json_path = output / "{}.json".format(code["name"])
    with open(json_path, "w") as handle:
        json.dump(code, handle, indent=1)
        handle.write("\n")
    apb_path = output / "{}.apb".format(code["name"])
    with open(apb_path, "w") as handle:
        common.write_comment_header(
            handle, "Shadow bank load for code {}".format(code["name"]),
            command,
            ["{}".format(code["title"]),
             "error rate {}, priors {} and {}, norm {}".format(
                 code["error_rate"], code["prior_x"][0], code["prior_x"][1], code["norm"]),
             "format: address data, both hexadecimal, one APB write a line"])
        previous_group = None
        for address, data, group in register_writes(code) + soft_prior_writes(code):
            if group != previous_group:
                handle.write("# {}\n".format(group))
                previous_group = group
            handle.write("{:04X} {:08X}\n".format(address, data))
    print("  wrote {} and {}".format(json_path, apb_path))


# Sizes of the reduced build (CQ_REDUCED in cq_pkg)
REDUCED_CIRC = 4
REDUCED_BLOCK_ROWS = 2
REDUCED_DATA_BLOCKS = 2
REDUCED_MEAS_BLOCKS = 1
REDUCED_LAYER_MAX = 4
REDUCED_SIDE_CIRC_MAX = 8
REDUCED_NUM_OBS = 4
REDUCED_NO_H0_ROW = [(1, 0, 0), (3, 0, 2)]


def reduced_code(memory3=False, no_h0=False):
    """Code of the reduced build, with p = 1 + y^2 over circulants of 4.

    H_X = diag(p, p) and H_Z = [[p, y p], [y p, p]], so every product of an X
    row and a Z row is a multiple of p^2 = 0. Side X carries the measurement
    block (column block 2) in H0 and H1 of both block rows. Side Z has four
    data entries a row and no room for measurement entries. Each side fills
    its 8 circulants, and H1 and H2 both appear on both sides. k = 2.

    With memory3 set, the last entry of X row 1 and of Z row 0 moves from H2 to
    H3 (code reduced_m3), which leaves the static code as it is and keeps H2
    on side Z. With no_h0 also set, X row 0 becomes REDUCED_NO_H0_ROW (code
    reduced_m3_no_h0).
    """
    rows_x = [
        [(0, 0, 0), (0, 2, 0), (1, 0, 2), (1, 2, 0)],
        [(0, 1, 0), (0, 2, 0), (1, 2, 0), (2, 1, 2)],
    ]
    rows_z = [
        [(0, 0, 0), (0, 1, 1), (1, 0, 2), (2, 1, 3)],
        [(0, 0, 1), (0, 1, 0), (1, 1, 2), (2, 0, 3)],
    ]
    name = "reduced"
    if memory3:
        name = "reduced_m3"
        rows_x[1][3] = (3, 1, 2)
        rows_z[0][3] = (3, 1, 3)
    option = "memory3" if memory3 else "reduced"
    title = "reduced build, two block rows, circulants of 4{}".format(", H3 on both sides" if memory3 else "")
    if memory3 and no_h0:
        name = "reduced_m3_no_h0"
        option = "no-h0-row"
        rows_x[0] = list(REDUCED_NO_H0_ROW)
        title += ", X row 0 of data entries in H1 and H3 only"
    circ = REDUCED_CIRC
    data_blocks = REDUCED_DATA_BLOCKS
    print("code {}: {} block rows, {} data and {} measurement column blocks, circulants of {}".format(
        name, REDUCED_BLOCK_ROWS, data_blocks, REDUCED_MEAS_BLOCKS, circ))

    # Check the table limits of the reduced build
    for side, rows in (("x", rows_x), ("z", rows_z)):
        if sum(len(entries) for entries in rows) > REDUCED_SIDE_CIRC_MAX:
            sys.exit("reduced: too many circulants on side {}".format(side))
        for entries in rows:
            keys = [(coupling, block) for coupling, block, _ in entries]
            if len(entries) > REDUCED_LAYER_MAX or len(set(keys)) != len(keys) or keys != sorted(keys):
                sys.exit("reduced: side {} breaks the row rules: {}".format(side, entries))
            for coupling, block, shift in entries:
                if coupling > common.MEMORY or not 0 <= shift < circ or block >= data_blocks + REDUCED_MEAS_BLOCKS:
                    sys.exit("reduced: bad entry {} on side {}".format((coupling, block, shift), side))

    # Check H_X H_Z^T = 0 over GF(2) on the static code
    def static(rows):
        matrix = np.zeros((len(rows) * circ, data_blocks * circ), dtype=np.uint8)
        for row, entries in enumerate(rows):
            for _, block, shift in entries:
                if block < data_blocks:
                    for lane in range(circ):
                        matrix[row * circ + lane, block * circ + (lane + shift) % circ] ^= 1
        return GF2(matrix)

    static_x = static(rows_x)
    static_z = static(rows_z)
    if np.count_nonzero(static_x @ static_z.T):
        sys.exit("reduced: H_X H_Z^T is not zero")
    rank_x = np.linalg.matrix_rank(static_x)
    rank_z = np.linalg.matrix_rank(static_z)
    dimension = data_blocks * circ - rank_x - rank_z
    print("  galois: H_X H_Z^T = 0 over GF(2), rank H_X {}, rank H_Z {}, k = {}".format(rank_x, rank_z, dimension))
    obs_x = logical_basis(static_z, static_x)
    obs_z = logical_basis(static_x, static_z)
    if not 0 < dimension <= REDUCED_NUM_OBS or obs_x.shape[0] != dimension or obs_z.shape[0] != dimension:
        sys.exit("reduced: k = {} and logical bases {} and {} do not fit".format(
            dimension, obs_x.shape[0], obs_z.shape[0]))
    if np.count_nonzero(static_x @ obs_z.T) or np.count_nonzero(static_z @ obs_x.T):
        sys.exit("reduced: a logical operator fails its own checks")

    return {
        "name": name,
        "generated_by": "dv/scripts/cq_codes.py --{}, do not edit".format(option),
        "title": title,
        "error_rate": DESIGN_RATE,
        "prior_scale": common.PRIOR_SCALE,
        "block_rows": REDUCED_BLOCK_ROWS,
        "data_blocks": data_blocks,
        "meas_blocks": REDUCED_MEAS_BLOCKS,
        **setting_fields(STRENGTH_ON, [0] * data_blocks + [1] * REDUCED_MEAS_BLOCKS),
        "observables": dimension,
        "circulants_per_side": [8, 8],
        **row_fields(rows_x, rows_z),
        **observable_fields(obs_x, obs_z, np.zeros(0, dtype=np.uint8), 2),
    }


def write_reduced(output, memory3=False, no_h0=False):
    return write_reduced_files(reduced_code(memory3, no_h0), output)


def write_reduced_files(code, output):
    """Write the .json and .apb of a reduced-build code, which load only the rows and words of that build."""
    writes = []
    for address, data, group in register_writes(code):
        word = (address - REG_CIRC_BASE) // 4
        if address >= REG_OBS_BASE:
            word = (address - REG_OBS_BASE) // 4
            if word // 8 % 16 >= REDUCED_NUM_OBS or word % 8 != 0:
                continue
        elif address >= REG_CIRC_BASE:
            if word // 16 % 8 >= REDUCED_BLOCK_ROWS or word % 16 >= REDUCED_LAYER_MAX:
                continue
        writes.append((address, data, group))
    json_path = output / "{}.json".format(code["name"])
    with open(json_path, "w") as handle:
        json.dump(code, handle, indent=1)
        handle.write("\n")
    apb_path = output / "{}.apb".format(code["name"])
    with open(apb_path, "w") as handle:
        handle.write("# Generated by {}, do not edit: shadow bank load for code {}\n".format(
            code["generated_by"].split(",")[0], code["name"]))
        handle.write("# {}, error rate {}, priors {}, norm {}\n".format(
            code["title"], code["error_rate"], code["prior_x"][0], code["norm"]))
        handle.write("# format: address data, both hexadecimal, one APB write a line\n")
        previous_group = None
        for address, data, group in writes:
            if group != previous_group:
                handle.write("# {}\n".format(group))
                previous_group = group
            handle.write("{:04X} {:08X}\n".format(address, data))
    print("  wrote {} and {}".format(json_path, apb_path))
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", default=str(common.CASES))
    parser.add_argument("--reduced", action="store_true", help="write only the reduced build's code")
    parser.add_argument("--random", action="store_true", help="write the random codes at the largest limits")
    parser.add_argument("--mixed-rows", action="store_true", help="write the random codes with rows of 1 to 10 entries")
    parser.add_argument("--meas-shift", action="store_true", help="write the code with shifted measurement circulants")
    parser.add_argument("--worst", action="store_true", help="write the slowest table found before the bound")
    parser.add_argument("--slot-accepted", action="store_true", help="write the slowest table the check accepts")
    parser.add_argument("--slot-refused", action="store_true", help="write the table just over the bound")
    parser.add_argument("--review-layers", action="store_true", help="write the design review's accumulator table")
    parser.add_argument("--review-shared", action="store_true", help="write the design review's shared-row table")
    parser.add_argument("--memory3", action="store_true", help="write the memory-3 reference codes")
    parser.add_argument("--random-memory3", action="store_true", help="write the random memory-3 codes")
    parser.add_argument("--no-h0-row", action="store_true", help="write the memory-3 tables without H0 in X row 0")
    parser.add_argument("--post", action="store_true", help="write the codes with the post-processor on")
    args = parser.parse_args()
    output = common.Path(args.output)
    output.mkdir(parents=True, exist_ok=True)
    if args.reduced:
        write_reduced(output)
        return
    if args.random:
        random_codes(output)
        return
    if args.mixed_rows:
        mixed_codes(output)
        return
    if args.meas_shift:
        meas_shift_code(output)
        return
    if args.memory3:
        memory3_codes(output)
        return
    if args.random_memory3:
        random_m3_codes(output)
        return
    if args.no_h0_row:
        no_h0_codes(output)
        return
    if args.post:
        post_codes(output)
        return
    for name, (option, _, _) in SLOT_TABLES.items():
        if getattr(args, option.replace("-", "_")):
            slot_table(name, output)
            return

    # Build, check and write every code
    codes = [
        build_code("largest", largest_blocks, STRENGTH_ON,
                   "largest configuration, memory term g = 2"),
        build_code("largest_nomem", largest_blocks, STRENGTH_OFF,
                   "largest configuration, memory term off"),
        build_code("pheno", pheno_blocks, STRENGTH_ON,
                   "phenomenological code, data in H0 only"),
        build_code("small", small_blocks, STRENGTH_ON,
                   "two block rows, four data blocks"),
    ]
    for code in codes:
        write_files(code, output)

    # Confirm the largest code sits at the specification limits
    check_largest(codes[0])
    print("all codes pass")


if __name__ == "__main__":
    main()
