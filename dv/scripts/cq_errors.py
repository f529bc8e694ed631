#!/usr/bin/env python3
# Phenomenological error sampler
"""Fault sampling and syndrome stimulus files for the decoder tests.

Each experiment of R rounds draws data faults (160 per side, used column
blocks only) and measurement faults (one per check) independently at rate p,
with no measurement faults in the final round. Detection events are
ev(t) = H0 e(t) ^ H1 e(t-1) ^ H2 e(t-2), truncated at the experiment start,
and the stream carries the raw syndromes s(t) = ev(t) ^ s(t-1). The true
observable flips are L times the sum of the data faults over the experiment.

A stimulus file (.stim) holds one round a line:

    seq first final xxxxxxxxxxxxxxxxxxxx zzzzzzzzzzzzzzzzzzzz

with seq as four hexadecimal digits, first and final as 0 or 1, and the 80 X
and 80 Z syndrome bits as 20 hexadecimal digits each (bit 0 least
significant). Comment lines start with #. A comment "# experiment N flips x
XXXX z ZZZZ" after an experiment's last round gives its true flips.

Without arguments the script writes the committed stimulus set. With --code
it writes one file of its own, for longer runs in the build folder.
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


def sample(code, rate, rounds, experiments, seed, verbose=True):
    """Draw faults, events, raw syndromes and true flips for equal-length experiments."""
    rng = np.random.default_rng(seed)
    mask = variable_mask(code)
    faults = (rng.random((experiments, rounds, NUM_SIDES, VARS)) < rate) & mask
    faults[:, rounds - 1, :, DATA_VARS:] = False
    faults = faults.astype(np.uint8)

    # Check the fault count against the binomial spread
    trials = experiments * NUM_SIDES * (rounds * int(mask[:DATA_VARS].sum()) + (rounds - 1) * int(mask[DATA_VARS:].sum()))
    count = int(faults.sum())
    low, high = scipy.stats.binom.interval(0.999999, trials, rate)
    if verbose:
        print("sampled {} experiments of {} rounds at p = {}: {} faults (expected {:.0f})".format(
            experiments, rounds, rate, count, trials * rate))
    if rate > 0 and not low <= count <= high:
        sys.exit("fault count {} outside the binomial interval [{}, {}]".format(count, low, high))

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


def flip_hex(bits):
    return common.to_hex(bits, 4)


def write_stim(path, code, rate, seed, lengths, first_seq=0, title=None):
    """Write back-to-back experiments of the given lengths into one stimulus file."""
    seq = first_seq
    lines = []
    total_rounds = 0
    for index, length in enumerate(lengths):
        drawn = sample(code, rate, length, 1, seed + index, verbose=False)
        for round_index in range(length):
            first = int(round_index == 0)
            final = int(round_index == length - 1)
            x_bits = drawn["syndromes"][0, round_index, 0]
            z_bits = drawn["syndromes"][0, round_index, 1]
            lines.append("{:04x} {} {} {} {}".format(
                seq, first, final, common.to_hex(x_bits, 20), common.to_hex(z_bits, 20)))
            seq = (seq + 1) & 0xFFFF
        total_rounds += length
        lines.append("# experiment {} flips x {} z {}".format(
            index, flip_hex(drawn["flips"][0, 0]), flip_hex(drawn["flips"][0, 1])))
    with open(path, "w") as handle:
        common.write_comment_header(
            handle, title or "Syndrome stream {}".format(Path(path).stem), REGENERATE,
            ["code {}, p = {}, seed {}, experiment lengths {}".format(code.name, rate, seed, list(lengths)),
             "columns: seq first final x_syndrome z_syndrome"])
        handle.write("\n".join(lines) + "\n")
    print("wrote {} ({} experiments, {} rounds)".format(path, len(lengths), total_rounds))


def read_stim(path):
    """Rounds of a stimulus file as (seq, first, final, syndromes [2, 80])."""
    rounds = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            seq, first, final, x_text, z_text = line.split()
            syndromes = np.stack([common.from_hex(x_text, CHECKS), common.from_hex(z_text, CHECKS)])
            rounds.append((int(seq, 16), int(first), int(final), syndromes))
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", help="code file; without it the committed set is written")
    parser.add_argument("--rate", type=float)
    parser.add_argument("--rounds", type=int, default=16)
    parser.add_argument("--experiments", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", help="stimulus file, or the case folder for the committed set")
    args = parser.parse_args()

    if args.code is None:
        committed_set(Path(args.output) if args.output else common.CASES)
        return
    code = common.Code(args.code)
    rate = code.error_rate if args.rate is None else args.rate
    output = Path(args.output) if args.output else common.BUILD / "{}_{}.stim".format(code.name, args.seed)
    output.parent.mkdir(parents=True, exist_ok=True)
    write_stim(output, code, rate, args.seed, [args.rounds] * args.experiments)


if __name__ == "__main__":
    main()
