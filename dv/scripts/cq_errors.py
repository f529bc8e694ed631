#!/usr/bin/env python3
# Phenomenological error sampler
"""Fault sampling and syndrome stimulus files for the decoder tests.

Each experiment of R rounds draws data faults (160 per side, used column
blocks only) and measurement faults (one per check) independently at rate p,
with no measurement faults in the final round. Detection events are
ev(t) = H0 e(t) ^ H1 e(t-1) ^ H2 e(t-2) ^ H3 e(t-3), truncated at the experiment start,
and the stream carries the raw syndromes s(t) = ev(t) ^ s(t-1). The true
observable flips are L times the sum of the data faults over the experiment.

Soft experiments take their measurement faults from Gaussian readout noise
instead. Every measurement reads as its true outcome (+1 or -1) plus noise of
deviation sigma, chosen so that the sign is wrong with probability p. A wrong
sign is the fault, and the magnitude picks the bin (cq_common.BIN_THRESHOLDS).
Data faults are drawn as in the hard model.

The memory-3 codes take the circuit-level fault model of cq_codes.py, whose
fault classes are the code's columns: a data fault flips the detectors of
its entries k rounds after it, and a measurement fault those of its own
entries. Every fault is drawn at rate p, but only where all of its detectors
fall inside the experiment, so a variable whose entries reach k rounds ahead
takes no fault in the last k rounds. For measurement faults in H0 and H1
this is the rule of the final round above. Soft rounds take their
measurement faults and bins from readout noise as before, with the same
restriction.

A stimulus file (.stim) holds one round a line:

    seq first final xxxxxxxxxxxxxxxxxxxx zzzzzzzzzzzzzzzzzzzz [x_bins z_bins]

with seq as four hexadecimal digits, first and final as 0 or 1, and the 80 X
and 80 Z syndrome bits as 20 hexadecimal digits each (bit 0 least
significant). A soft round adds the 80 bin nibbles of each side as 80
hexadecimal digits, nibble i at bits 4i+3:4i, as the stream carries them.
Comment lines start with #. A comment "# experiment N flips x XXXX z ZZZZ"
after an experiment's last round gives its true flips.

Without arguments the script writes the committed hard stimulus set, with
--soft the committed soft set, with --memory3 the memory-3 set, and with
--post the set for the codes with the post-processor on. With
--code it writes one file of its own, for longer runs in the build folder
(with --circuit under the circuit-level fault model).
"""

import argparse
import sys
from pathlib import Path

import numpy as np
import scipy.sparse
import scipy.stats

import cq_common as common
from cq_common import CHECKS, COUPLINGS, DATA_VARS, NUM_SIDES, VARS

REGENERATE = "python3 dv/scripts/cq_errors.py"
REGENERATE_SOFT = "python3 dv/scripts/cq_errors.py --soft"
REGENERATE_M3 = "python3 dv/scripts/cq_errors.py --memory3"
REGENERATE_POST = "python3 dv/scripts/cq_errors.py --post"
BIN_DIGITS = common.MEAS_VARS


def variable_mask(code):
    """Variables that exist in the code: used data blocks and measurement blocks."""
    mask = np.zeros(VARS, dtype=bool)
    mask[: code.data_blocks * common.CIRC] = True
    first_meas = common.DATA_BLOCKS * common.CIRC
    mask[first_meas: first_meas + code.meas_blocks * common.CIRC] = True
    return mask


def sparse_checks(code):
    return [[scipy.sparse.csr_matrix(code.h[side, coupling].astype(np.int32))
             for coupling in range(COUPLINGS)] for side in range(NUM_SIDES)]


def detection_events(checks, faults):
    """Events [E, R, side, 80] from faults [E, R, side, 240], coupling cut at round 0."""
    experiments, rounds = faults.shape[:2]
    events = np.zeros((experiments, rounds, NUM_SIDES, CHECKS), dtype=np.uint8)
    for side in range(NUM_SIDES):
        for coupling in range(COUPLINGS):
            if rounds <= coupling:
                continue
            source = faults[:, : rounds - coupling, side].reshape(-1, VARS).astype(np.int32)
            product = (checks[side][coupling] @ source.T).T % 2
            events[:, coupling:, side] ^= product.reshape(experiments, rounds - coupling, CHECKS).astype(np.uint8)
    return events


def check_count(faults, mask, rate, rounds, experiments):
    """Stop when the fault count lies outside the binomial spread, and return it with its mean."""
    trials = experiments * NUM_SIDES * (rounds * int(mask[:DATA_VARS].sum()) + (rounds - 1) * int(mask[DATA_VARS:].sum()))
    return check_spread(int(faults.sum()), trials, rate), trials * rate


def check_spread(count, trials, rate):
    """Stop when a fault count lies outside the binomial spread of its trials, and return it."""
    low, high = scipy.stats.binom.interval(0.999999, trials, rate)
    if rate > 0 and not low <= count <= high:
        sys.exit("fault count {} outside the binomial interval [{}, {}]".format(count, low, high))
    return count


def outcomes(code, faults):
    """Events, raw syndromes and true flips of faults [E, R, side, 240]."""
    events = detection_events(sparse_checks(code), faults)
    syndromes = np.bitwise_xor.accumulate(events, axis=1)
    totals = np.bitwise_xor.reduce(faults[..., :DATA_VARS], axis=1).astype(np.int32)
    flips = np.einsum("esv,sov->eso", totals, code.obs.astype(np.int32)) % 2
    return {
        "faults": faults,
        "events": events,
        "syndromes": syndromes,
        "flips": flips.astype(np.uint8),
    }


def sample(code, rate, rounds, experiments, seed, verbose=True):
    """Draw faults, events, raw syndromes and true flips for equal-length experiments."""
    rng = np.random.default_rng(seed)
    mask = variable_mask(code)
    faults = (rng.random((experiments, rounds, NUM_SIDES, VARS)) < rate) & mask
    faults[:, rounds - 1, :, DATA_VARS:] = False
    faults = faults.astype(np.uint8)

    # Check the fault count against the binomial spread
    count, mean = check_count(faults, mask, rate, rounds, experiments)
    if verbose:
        print("sampled {} experiments of {} rounds at p = {}: {} faults (expected {:.0f})".format(
            experiments, rounds, rate, count, mean))
    return outcomes(code, faults)


def sample_soft(code, rate, rounds, experiments, seed, verbose=True):
    """Draw as sample(), with measurement faults and bins [E, R, side, 80] from readout noise."""
    rng = np.random.default_rng(seed)
    mask = variable_mask(code)
    data = (rng.random((experiments, rounds, NUM_SIDES, DATA_VARS)) < rate) & mask[:DATA_VARS]

    # Read every measurement relative to its true outcome, so a negative reading is a fault
    sigma = common.readout_sigma(rate)
    reading = 1.0 + sigma * rng.standard_normal((experiments, rounds, NUM_SIDES, common.MEAS_VARS))
    bins = np.searchsorted(common.BIN_THRESHOLDS, np.abs(reading), side="right").astype(np.uint8)
    measurement = (reading < 0) & mask[DATA_VARS:]
    measurement[:, rounds - 1] = False
    faults = np.concatenate([data, measurement], axis=-1).astype(np.uint8)

    # Check the fault count against the binomial spread
    count, mean = check_count(faults, mask, rate, rounds, experiments)
    if verbose:
        print("sampled {} soft experiments of {} rounds at p = {} (sigma {:.4f}): {} faults (expected {:.0f})".format(
            experiments, rounds, rate, sigma, count, mean))
    return dict(outcomes(code, faults), bins=bins)


def fault_reach(code):
    """Largest coupling among each variable's entries, per side, or -1 for a variable with none."""
    reach = np.full((NUM_SIDES, VARS), -1)
    for side in range(NUM_SIDES):
        for coupling in range(COUPLINGS):
            reach[side, code.h[side, coupling].any(axis=0)] = coupling
    return reach


def circuit_mask(code, rounds):
    """Variables [R, side, 240] whose detectors all fall inside an experiment of R rounds."""
    reach = fault_reach(code)
    mask = np.zeros((rounds, NUM_SIDES, VARS), dtype=bool)
    for index in range(rounds):
        mask[index] = (reach >= 0) & (index + reach <= rounds - 1)
    return mask


def sample_circuit(code, rate, rounds, experiments, seed, soft=False, verbose=True):
    """Draw as sample() or sample_soft() under the circuit-level fault model."""
    rng = np.random.default_rng(seed)
    mask = circuit_mask(code, rounds)
    data = rng.random((experiments, rounds, NUM_SIDES, DATA_VARS)) < rate
    sigma = common.readout_sigma(rate) if soft and rate > 0 else 0.0
    if soft:
        reading = 1.0 + sigma * rng.standard_normal((experiments, rounds, NUM_SIDES, common.MEAS_VARS))
        bins = np.searchsorted(common.BIN_THRESHOLDS, np.abs(reading), side="right").astype(np.uint8)
        measurement = reading < 0
    else:
        measurement = rng.random((experiments, rounds, NUM_SIDES, common.MEAS_VARS)) < rate
    faults = (np.concatenate([data, measurement], axis=-1) & mask).astype(np.uint8)

    # Check the fault count against the binomial spread
    trials = experiments * int(mask.sum())
    count = check_spread(int(faults.sum()), trials, rate)
    if verbose:
        print("sampled {} circuit-level {}experiments of {} rounds at p = {}: {} faults (expected {:.0f})".format(
            experiments, "soft " if soft else "", rounds, rate, count, trials * rate))
    drawn = outcomes(code, faults)
    if soft:
        drawn["bins"] = bins
    return drawn


def bins_hex(bins, reserved=None):
    value = 0
    for nibble, level in enumerate(bins):
        high = 0 if reserved is None else int(reserved[nibble])
        value |= (int(level) | high << 3) << (4 * nibble)
    return format(value, "0{}x".format(BIN_DIGITS))


def flip_hex(bits):
    return common.to_hex(bits, 4)


def write_stim(path, code, rate, seed, lengths, first_seq=0, title=None, soft=None, reserved=False,
               regenerate=REGENERATE, notes=(), circuit=False):
    """Write back-to-back experiments of the given lengths into one stimulus file.

    soft gives each experiment's soft flags, one per round, and switches to the readout-noise
    model. With reserved set, the top bit of every bin nibble is drawn at random. With circuit
    set, faults follow the circuit-level fault model.
    """
    seq = first_seq
    lines = []
    total_rounds = 0
    soft_rounds = 0
    spare = np.random.default_rng([seed, 1])
    for index, length in enumerate(lengths):
        if circuit:
            drawn = sample_circuit(code, rate, length, 1, seed + index, soft is not None, verbose=False)
        elif soft is None:
            drawn = sample(code, rate, length, 1, seed + index, verbose=False)
        else:
            drawn = sample_soft(code, rate, length, 1, seed + index, verbose=False)
        for round_index in range(length):
            first = int(round_index == 0)
            final = int(round_index == length - 1)
            x_bits = drawn["syndromes"][0, round_index, 0]
            z_bits = drawn["syndromes"][0, round_index, 1]
            line = "{:04x} {} {} {} {}".format(
                seq, first, final, common.to_hex(x_bits, 20), common.to_hex(z_bits, 20))
            if soft is not None and soft[index][round_index]:
                for side in range(NUM_SIDES):
                    high = spare.integers(0, 2, common.MEAS_VARS) if reserved else None
                    line += " " + bins_hex(drawn["bins"][0, round_index, side], high)
                soft_rounds += 1
            lines.append(line)
            seq = (seq + 1) & 0xFFFF
        total_rounds += length
        lines.append("# experiment {} flips x {} z {}".format(
            index, flip_hex(drawn["flips"][0, 0]), flip_hex(drawn["flips"][0, 1])))
    columns = "columns: seq first final x_syndrome z_syndrome"
    if soft is not None:
        columns += ", and x_bins z_bins on soft rounds"
    with open(path, "w") as handle:
        common.write_comment_header(
            handle, title or "Syndrome stream {}".format(Path(path).stem), regenerate,
            ["code {}, p = {}, seed {}, experiment lengths {}".format(code.name, rate, seed, list(lengths))]
            + list(notes) + [columns])
        handle.write("\n".join(lines) + "\n")
    print("wrote {} ({} experiments, {} rounds, {} soft)".format(path, len(lengths), total_rounds, soft_rounds))


def read_bins(text):
    value = int(text, 16)
    return np.array([(value >> (4 * nibble)) & common.BIN_MASK for nibble in range(common.MEAS_VARS)],
                    dtype=np.uint8)


def read_stim(path):
    """Rounds of a stimulus file as (seq, first, final, syndromes [2, 80], bins [2, 80] or None)."""
    rounds = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            if len(words) not in (5, 7):
                sys.exit("{}:{}: a round has 5 or 7 columns, not {}".format(path, number, len(words)))
            seq, first, final, x_text, z_text = words[:5]
            syndromes = np.stack([common.from_hex(x_text, CHECKS), common.from_hex(z_text, CHECKS)])
            bins = np.stack([read_bins(text) for text in words[5:]]) if len(words) == 7 else None
            rounds.append((int(seq, 16), int(first), int(final), syndromes, bins))
    return rounds


def committed_set(output):
    largest = common.Code(output / "largest.json")
    small = common.Code(output / "small.json")
    pheno = common.Code(output / "pheno.json")

    # Write the top-level stimulus set
    write_stim(output / "largest_p.stim", largest, 0.01, 101, [16, 16, 16],
               title="Three experiments on the largest code")
    write_stim(output / "largest_zero.stim", largest, 0.0, 102, [16, 16],
               title="All-zero syndrome stream")
    write_stim(output / "small_b2b.stim", small, 0.02, 103, [1, 2, 3, 5, 8, 1],
               first_seq=0xFFF8, title="Back-to-back short experiments with sequence wrap")
    write_stim(output / "pheno_p.stim", pheno, 0.01, 104, [16, 16],
               title="Two experiments on the phenomenological code")


def soft_set(output):
    largest = common.Code(output / "largest.json")
    shifted = common.Code(output / "meas_shift.json")
    rng = np.random.default_rng(401)

    # Write the all-soft stream
    lengths = [16, 16, 16]
    write_stim(output / "largest_soft.stim", largest, 0.01, 201, lengths,
               title="Soft rounds on the largest code", regenerate=REGENERATE_SOFT,
               soft=[[True] * length for length in lengths])

    # Mix hard and soft rounds within and across experiments
    lengths = [16, 16, 8, 5, 1, 12, 3, 1]
    pattern = [
        list(rng.random(16) < 0.5),
        [False] * 16,
        [round_index % 2 == 0 for round_index in range(8)],
        [True] * 5,
        [True],
        list(rng.random(12) < 0.5),
        [False, True, True],
        [False],
    ]
    write_stim(output / "largest_mixed.stim", largest, 0.01, 301, lengths, first_seq=0xFFF0,
               title="Hard and soft rounds mixed on the largest code", regenerate=REGENERATE_SOFT,
               soft=pattern, reserved=True,
               notes=["the reserved top bit of every bin nibble is drawn at random and must be ignored"])

    # Place bins by variable on a code with shifted measurement circulants
    lengths = [16, 16, 16]
    pattern = [[True] * 16, [True] * 16, list(rng.random(16) < 0.5)]
    write_stim(output / "meas_shift_soft.stim", shifted, 0.01, 501, lengths,
               title="Soft rounds on the code with shifted measurement circulants",
               regenerate=REGENERATE_SOFT, soft=pattern)


def memory3_set(output):
    largest = common.Code(output / "largest_m3.json")
    h3_meas = common.Code(output / "h3_meas.json")
    rng = np.random.default_rng(701)
    model = ["circuit-level fault model"]

    # Write hard, zero and mixed streams on the largest memory-3 code
    write_stim(output / "largest_m3_p.stim", largest, 0.01, 601, [16, 16, 16],
               title="Three experiments on the largest memory-3 code", regenerate=REGENERATE_M3,
               notes=model, circuit=True)
    write_stim(output / "largest_m3_zero.stim", largest, 0.0, 602, [16, 16],
               title="All-zero syndrome stream on the largest memory-3 code", regenerate=REGENERATE_M3,
               notes=model, circuit=True)
    lengths = [16, 16, 12, 4, 1, 16]
    pattern = [list(rng.random(length) < 0.25) for length in lengths]
    write_stim(output / "largest_m3_soft.stim", largest, 0.01, 603, lengths, first_seq=0xFFF4,
               title="Hard and soft rounds mixed on the largest memory-3 code", regenerate=REGENERATE_M3,
               soft=pattern, notes=model + ["each round soft with probability 0.25"], circuit=True)

    # Write soft rounds whose measurement blocks are first read at position 3
    lengths = [16, 16, 16]
    pattern = [[True] * 16, [True] * 16, list(rng.random(16) < 0.5)]
    write_stim(output / "h3_meas_soft.stim", h3_meas, 0.01, 604, lengths,
               title="Soft rounds on the code with measurement entries in H3 only", regenerate=REGENERATE_M3,
               soft=pattern, notes=model, circuit=True)


def post_set(output):
    largest = common.Code(output / "largest_post.json")
    memory3 = common.Code(output / "largest_m3_post.json")
    rng = np.random.default_rng(901)

    # The rate is high so that many sides are post-processed. Each seed gives a stream whose
    # results change when the corrections fold before phase A instead of after it.
    timing = ["seed picked so that folding the corrections before phase A changes the results"]

    # Write hard rounds on both codes under their own fault models
    write_stim(output / "largest_post_p.stim", largest, 0.03, 804, [16, 16, 16],
               title="Three experiments on the largest code with the post-processor on", regenerate=REGENERATE_POST,
               notes=timing)
    write_stim(output / "largest_m3_post_p.stim", memory3, 0.03, 820, [16, 16, 16],
               title="Three experiments on the largest memory-3 code with the post-processor on",
               regenerate=REGENERATE_POST, notes=["circuit-level fault model"] + timing, circuit=True)

    # Mix hard and soft rounds, back to back from near the sequence wrap
    lengths = [16, 16, 8, 1, 12]
    pattern = [list(rng.random(length) < 0.5) for length in lengths]
    write_stim(output / "largest_post_mixed.stim", largest, 0.03, 804, lengths, first_seq=0xFFF6,
               title="Hard and soft rounds mixed on the largest code with the post-processor on",
               regenerate=REGENERATE_POST, soft=pattern, notes=["each round soft with probability 0.5"] + timing)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", help="code file; without it the committed set is written")
    parser.add_argument("--soft", action="store_true", help="write the committed soft set, or soft rounds only")
    parser.add_argument("--memory3", action="store_true", help="write the committed memory-3 set")
    parser.add_argument("--post", action="store_true", help="write the committed set with the post-processor on")
    parser.add_argument("--circuit", action="store_true", help="draw under the circuit-level fault model")
    parser.add_argument("--rate", type=float)
    parser.add_argument("--rounds", type=int, default=16)
    parser.add_argument("--experiments", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", help="stimulus file, or the case folder for the committed set")
    args = parser.parse_args()

    if args.code is None:
        if args.memory3:
            memory3_set(Path(args.output) if args.output else common.CASES)
        elif args.post:
            post_set(Path(args.output) if args.output else common.CASES)
        elif args.soft:
            soft_set(Path(args.output) if args.output else common.CASES)
        else:
            committed_set(Path(args.output) if args.output else common.CASES)
        return
    code = common.Code(args.code)
    rate = code.error_rate if args.rate is None else args.rate
    output = Path(args.output) if args.output else common.BUILD / "{}_{}.stim".format(code.name, args.seed)
    output.parent.mkdir(parents=True, exist_ok=True)
    soft = [[True] * args.rounds] * args.experiments if args.soft else None
    write_stim(output, code, rate, args.seed, [args.rounds] * args.experiments, soft=soft, circuit=args.circuit)


if __name__ == "__main__":
    main()
