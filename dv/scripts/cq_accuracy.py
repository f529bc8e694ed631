#!/usr/bin/env python3
# Fixed-point accuracy check
"""Logical failure rate of the fixed-point decoder against the float model.

Both models run the same schedule on the same fixed-seed sample of
experiments of 16 rounds at a phenomenological error rate p. An experiment
fails when any observable of its final frame differs from the true flips.
The check passes when the float failure rate lies between 1% and 10% and
the fixed-point rate is at most 1.25 times the float rate. Priors come from
p as in the code file (the fixed-point priors are rounded to 6 bits).

With --scan the script decodes a smaller sample at several rates and prints
the float failure rate of each, which is how the rate was chosen.

Usage: cq_accuracy.py [--code CODE.json] [--rate P] [--experiments N] [--seed S] [--scan]
"""

import argparse
import sys
import time

import numpy as np
import scipy.stats

import cq_common as common
import cq_decoder as decoder
import cq_errors as errors
from cq_common import NUM_SIDES, WINDOW

ROUNDS = 16
EXPERIMENTS = 2000
SEED = 2024
RATE = 0.003
RATIO_LIMIT = 1.25
FLOAT_RANGE = (0.01, 0.10)
CHUNK = 1000


def decode_batch(code, mode, events, rate):
    """Decode aligned experiments [E, R, side, 80] and return faults, residuals and frames."""
    batch, rounds = events.shape[:2]
    model = decoder.WindowModel(code, mode, batch, rate)
    faults = np.zeros((batch, rounds, NUM_SIDES, common.VARS), dtype=np.uint8)
    residual = np.zeros((batch, rounds, NUM_SIDES, common.CHECKS), dtype=np.uint8)
    committed = 0
    for index in range(rounds + WINDOW - 1):
        if index < rounds:
            entry = {"valid": True, "first": index == 0, "final": index == rounds - 1, "exp": 0, "seq": index}
            record = model.slot(entry, events[:, index])
        else:
            record = model.slot(None)
        if record:
            faults[:, record["seq"]] = record["faults"]
            residual[:, record["seq"]] = record["residual"]
            committed += 1
    if committed != rounds:
        sys.exit("{} of {} rounds committed".format(committed, rounds))
    return faults, residual, model.frame.copy()


def failure_count(code, mode, drawn, rate):
    """Failed experiments of one mode, with the residual invariant checked."""
    events = drawn["events"]
    failed = np.zeros(events.shape[0], dtype=bool)
    for start in range(0, events.shape[0], CHUNK):
        chunk = slice(start, start + CHUNK)
        faults, residual, frame = decode_batch(code, mode, events[chunk], rate)
        mismatches = decoder.check_invariant(code, events[chunk], faults, residual)
        if mismatches:
            sys.exit("{} mode: residual invariant fails in {} bits".format(mode, mismatches))
        wrong = frame[:, :, : code.num_obs] != drawn["flips"][chunk][:, :, : code.num_obs]
        failed[chunk] = wrong.any(axis=(1, 2))
    return failed


def interval(count, total):
    result = scipy.stats.binomtest(int(count), int(total))
    low, high = result.proportion_ci(0.95)
    return low, high


def run(code, rate, experiments, seed):
    started = time.time()
    drawn = errors.sample(code, rate, ROUNDS, experiments, seed)
    results = {}
    for mode in ("float", "fixed"):
        mode_start = time.time()
        failed = failure_count(code, mode, drawn, rate)
        results[mode] = failed
        low, high = interval(failed.sum(), experiments)
        print("  {:5s}: {} of {} experiments fail, rate {:.4f} (95% interval {:.4f} to {:.4f}), {:.0f} s".format(
            mode, int(failed.sum()), experiments, failed.mean(), low, high, time.time() - mode_start))
    both = int((results["float"] & results["fixed"]).sum())
    print("  failing in both models: {}".format(both))
    return results["float"].mean(), results["fixed"].mean(), time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", default=str(common.CASES / "largest.json"))
    parser.add_argument("--rate", type=float, default=RATE)
    parser.add_argument("--experiments", type=int, default=EXPERIMENTS)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--scan", action="store_true")
    args = parser.parse_args()
    code = common.Code(args.code)

    # Scan rates on a small sample
    if args.scan:
        for rate in (0.005, 0.01, 0.015, 0.02, 0.03):
            print("rate {}".format(rate))
            run(code, rate, min(args.experiments, 400), args.seed)
        return

    # Compare both models at the chosen rate
    print("accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}".format(
        code.name, args.rate, args.experiments, ROUNDS, args.seed))
    float_rate, fixed_rate, elapsed = run(code, args.rate, args.experiments, args.seed)
    ratio = fixed_rate / float_rate if float_rate > 0 else float("inf")
    print("float failure rate {:.4f}, fixed-point failure rate {:.4f}, ratio {:.3f} (limit {})".format(
        float_rate, fixed_rate, ratio, RATIO_LIMIT))
    print("run time {:.0f} s".format(elapsed))
    problems = []
    if not FLOAT_RANGE[0] <= float_rate <= FLOAT_RANGE[1]:
        problems.append("float failure rate outside {} to {}".format(*FLOAT_RANGE))
    if ratio > RATIO_LIMIT:
        problems.append("ratio above {}".format(RATIO_LIMIT))
    if problems:
        print("FAIL: " + ", ".join(problems))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
