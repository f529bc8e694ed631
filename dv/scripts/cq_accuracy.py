#!/usr/bin/env python3
# Fixed-point accuracy check
"""Logical failure rate of the fixed-point decoder against the float model.

Both models run the same schedule on the same fixed-seed sample of
experiments of 16 rounds at a phenomenological error rate p. An experiment
fails when any observable of its final frame differs from the true flips.
The check passes when the float failure rate lies between 1% and 10% and
the fixed-point rate is at most 1.25 times the float rate. Priors come from
p as in the code file (the fixed-point priors are rounded to 6 bits).

Soft readout is then checked on samples of the readout-noise model, with
every round soft. The fixed-point soft failure rate must be at most 1.25 times
the float soft rate at SOFT_RATE, where the float soft model fails 1% to 10%,
and the fixed-point soft rate must be below the fixed-point hard rate of the
same experiments at p = 0.003. Both fixed-point models load the priors and the
soft prior table that the error rate gives (Code.at_rate), and the float model
uses the exact log-likelihood ratios.

The post-processor is then checked on the hard sample of the first
comparison: the fixed-point failure rate with the post-processor on (levels
at thresholds 4, 8 and 16) must be at most 1.25 times the float rate with it
on (candidates by exact |P|), and with it on the fixed-point failure rate and
the share of committed rounds left with unsatisfied detectors must both be
lower than with it off. Because the post-processor leaves few failures at
p = 0.003, both models with it on are also compared at POST_RATE, where the
float model with the post-processor fails 1% to 10%, against the same limit.

Last, the memory-3 code largest_m3 is decoded on a sample of its circuit-level
fault model (cq_errors.sample_circuit) at MEMORY3_RATE, where the fixed-point
failure rate must be at most 1.25 times the float rate and the float rate
must lie between 1% and 10%. The fixed-point model loads the priors of that
rate.

With --scan, --scan-soft, --scan-memory3 or --scan-post the script decodes a
smaller sample at several rates and prints the float failure rate of each
(with the post-processor on for --scan-post), which is how the rates were
chosen. With --hard-only it stops after the hard comparison, with
--post-only it makes the hard and post-processor comparisons alone, and with
--memory3-only it makes the memory-3 comparison alone.

Usage: cq_accuracy.py [--code CODE.json] [--rate P] [--soft-rate P] [--experiments N] [--seed S]
                      [--memory3-code CODE.json] [--memory3-rate P] [--post-rate P]
                      [--scan | --scan-soft | --scan-memory3 | --scan-post | --hard-only | --post-only
                       | --memory3-only]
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
SOFT_RATE = 0.008
MEMORY3_RATE = 0.005
POST_RATE = 0.008
RATIO_LIMIT = 1.25
FLOAT_RANGE = (0.01, 0.10)
CHUNK = 1000


def decode_batch(code, mode, events, rate, bins=None, post=False):
    """Decode aligned experiments [E, R, side, 80] and return faults, residuals and frames.

    With bins [E, R, side, 80] every round is soft. With post set the post-processor is on.
    """
    batch, rounds = events.shape[:2]
    model = decoder.WindowModel(code, mode, batch, rate, post=post)
    faults = np.zeros((batch, rounds, NUM_SIDES, common.VARS), dtype=np.uint8)
    residual = np.zeros((batch, rounds, NUM_SIDES, common.CHECKS), dtype=np.uint8)
    committed = 0
    for index in range(rounds + WINDOW - 1):
        if index < rounds:
            entry = {"valid": True, "first": index == 0, "final": index == rounds - 1, "soft": bins is not None,
                     "exp": 0, "seq": index}
            record = model.slot(entry, events[:, index], None if bins is None else bins[:, index])
        else:
            record = model.slot(None)
        if record:
            faults[:, record["seq"]] = record["faults"]
            residual[:, record["seq"]] = record["residual"]
            committed += 1
    if committed != rounds:
        sys.exit("{} of {} rounds committed".format(committed, rounds))
    return faults, residual, model.frame.copy()


def failure_count(code, mode, drawn, rate, soft=False, post=False, unsatisfied=None):
    """Failed experiments of one mode, with the residual invariant checked.

    unsatisfied, a list if given, receives per experiment the rounds committed with a
    nonzero residual on either side.
    """
    events = drawn["events"]
    failed = np.zeros(events.shape[0], dtype=bool)
    for start in range(0, events.shape[0], CHUNK):
        chunk = slice(start, start + CHUNK)
        bins = drawn["bins"][chunk] if soft else None
        faults, residual, frame = decode_batch(code, mode, events[chunk], rate, bins, post)
        mismatches = decoder.check_invariant(code, events[chunk], faults, residual)
        if mismatches:
            sys.exit("{} mode: residual invariant fails in {} bits".format(mode, mismatches))
        wrong = frame[:, :, : code.num_obs] != drawn["flips"][chunk][:, :, : code.num_obs]
        failed[chunk] = wrong.any(axis=(1, 2))
        if unsatisfied is not None:
            unsatisfied.extend(residual.any(axis=(2, 3)).sum(axis=1).tolist())
    return failed


def interval(count, total):
    result = scipy.stats.binomtest(int(count), int(total))
    low, high = result.proportion_ci(0.95)
    return low, high


def run(code, rate, experiments, seed, post=False, unsatisfied=None):
    started = time.time()
    drawn = errors.sample(code, rate, ROUNDS, experiments, seed)
    results = {}
    for mode in ("float", "fixed"):
        mode_start = time.time()
        results[mode] = failure_count(code, mode, drawn, rate, post=post,
                                      unsatisfied=unsatisfied if mode == "fixed" else None)
        report(mode, results[mode], experiments, time.time() - mode_start)
    both = int((results["float"] & results["fixed"]).sum())
    print("  failing in both models: {}".format(both))
    return results, time.time() - started


def report(label, failed, experiments, elapsed):
    low, high = interval(failed.sum(), experiments)
    print("  {}: {} of {} experiments fail, rate {:.4f} (95% interval {:.4f} to {:.4f}), {:.0f} s".format(
        label, int(failed.sum()), experiments, failed.mean(), low, high, elapsed))


def run_soft(code, rate, experiments, seed, pairs):
    """Decode one soft sample with each (label, mode, soft) of pairs and return the failures."""
    drawn = errors.sample_soft(code, rate, ROUNDS, experiments, seed)
    rated = code.at_rate(rate)
    results = {}
    for label, mode, soft in pairs:
        mode_start = time.time()
        model_code = rated if mode == "fixed" else code
        results[label] = failure_count(model_code, mode, drawn, rate, soft)
        report(label, results[label], experiments, time.time() - mode_start)
    return results


def run_memory3(code, rate, experiments, seed, modes=("float", "fixed")):
    """Decode one circuit-level sample of a memory-3 code in each mode and return the failures."""
    drawn = errors.sample_circuit(code, rate, ROUNDS, experiments, seed)
    rated = code.at_rate(rate)
    results = {}
    for mode in modes:
        mode_start = time.time()
        results[mode] = failure_count(rated if mode == "fixed" else code, mode, drawn, rate)
        report(mode, results[mode], experiments, time.time() - mode_start)
    return results


def failure_ratio(numerator, denominator):
    return numerator / denominator if denominator > 0 else float("inf")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", default=str(common.CASES / "largest.json"))
    parser.add_argument("--rate", type=float, default=RATE)
    parser.add_argument("--experiments", type=int, default=EXPERIMENTS)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--soft-rate", type=float, default=SOFT_RATE)
    parser.add_argument("--scan", action="store_true")
    parser.add_argument("--scan-soft", action="store_true")
    parser.add_argument("--scan-post", action="store_true")
    parser.add_argument("--hard-only", action="store_true")
    parser.add_argument("--post-only", action="store_true")
    parser.add_argument("--post-rate", type=float, default=POST_RATE)
    parser.add_argument("--memory3-code", default=str(common.CASES / "largest_m3.json"))
    parser.add_argument("--memory3-rate", type=float, default=MEMORY3_RATE)
    parser.add_argument("--scan-memory3", action="store_true")
    parser.add_argument("--memory3-only", action="store_true")
    args = parser.parse_args()
    code = common.Code(args.code)
    started = time.time()

    # Scan rates on a small sample
    if args.scan:
        for rate in (0.005, 0.01, 0.015, 0.02, 0.03):
            print("rate {}".format(rate))
            run(code, rate, min(args.experiments, 400), args.seed)
        return
    if args.scan_memory3:
        memory3 = common.Code(args.memory3_code)
        for rate in (0.002, 0.003, 0.004, 0.005, 0.006, 0.008):
            print("memory-3 rate {}".format(rate))
            run_memory3(memory3, rate, min(args.experiments, 400), args.seed, ("float",))
        return
    if args.scan_post:
        for rate in (0.004, 0.006, 0.008, 0.01, 0.015):
            print("post-processor rate {}".format(rate))
            drawn = errors.sample(code, rate, ROUNDS, min(args.experiments, 400), args.seed)
            mode_start = time.time()
            failed = failure_count(code, "float", drawn, rate, post=True)
            report("float, post-processor on", failed, len(failed), time.time() - mode_start)
        return
    if args.scan_soft:
        for rate in (0.003, 0.004, 0.005, 0.006, 0.008, 0.01):
            print("soft rate {}".format(rate))
            run_soft(code, rate, min(args.experiments, 400), args.seed, [("float soft", "float", True)])
        return

    problems = []
    summary = []
    if args.memory3_only:
        compare_memory3(args, summary, problems)
        finish(summary, problems, started)
        return

    # Compare both models at the chosen rate
    print("accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}".format(
        code.name, args.rate, args.experiments, ROUNDS, args.seed))
    unsatisfied_off = []
    hard, elapsed = run(code, args.rate, args.experiments, args.seed, unsatisfied=unsatisfied_off)
    float_rate, fixed_rate = hard["float"].mean(), hard["fixed"].mean()
    ratio = judge("hard", "", args.rate, fixed_rate, float_rate, summary, problems)
    print("float failure rate {:.4f}, fixed-point failure rate {:.4f}, ratio {:.3f} (limit {})".format(
        float_rate, fixed_rate, ratio, RATIO_LIMIT))
    print("run time {:.0f} s".format(elapsed))

    # Compare both models with the post-processor on, and on against off
    if not args.hard_only:
        compare_post(code, args, hard["fixed"], unsatisfied_off, summary, problems)
    if args.post_only:
        finish(summary, problems, started)
        return

    # Compare the soft models at their own rate
    if not args.hard_only:
        print("soft accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}, every round soft".format(
            code.name, args.soft_rate, args.experiments, ROUNDS, args.seed))
        soft = run_soft(code, args.soft_rate, args.experiments, args.seed,
                        [("float soft", "float", True), ("fixed soft", "fixed", True)])
        print("  failing in both models: {}".format(int((soft["float soft"] & soft["fixed soft"]).sum())))
        judge("soft", "soft ", args.soft_rate, soft["fixed soft"].mean(), soft["float soft"].mean(),
              summary, problems)

        # Compare soft with hard decoding of the same experiments
        print("soft against hard decoding of code {} at p = {}: {} experiments of {} rounds, seed {}".format(
            code.name, args.rate, args.experiments, ROUNDS, args.seed))
        gain = run_soft(code, args.rate, args.experiments, args.seed,
                        [("fixed hard", "fixed", False), ("fixed soft", "fixed", True)])
        fixed_hard = gain["fixed hard"].mean()
        fixed_soft = gain["fixed soft"].mean()
        print("  failing in both: {}".format(int((gain["fixed hard"] & gain["fixed soft"]).sum())))
        if not fixed_soft < fixed_hard:
            problems.append("soft decoding not below hard decoding at p = {}".format(args.rate))
        summary.append("soft against hard, p = {}: fixed soft {:.4f} against fixed hard {:.4f} (limit: lower)".format(
            args.rate, fixed_soft, fixed_hard))

        # Compare both models on the memory-3 code
        compare_memory3(args, summary, problems)
    finish(summary, problems, started)


def compare_post(code, args, fixed_off, unsatisfied_off, summary, problems):
    """Both models with the post-processor on, and the fixed-point model on against off."""
    print("post-processor accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}, thresholds {}".format(
        code.name, args.rate, args.experiments, ROUNDS, args.seed, list(code.post_thresholds)))
    unsatisfied_on = []
    results, elapsed = run(code, args.rate, args.experiments, args.seed, post=True, unsatisfied=unsatisfied_on)
    judge("post-processor on", "post-processor ", args.rate, results["fixed"].mean(), results["float"].mean(),
          summary, problems, own_rate=False)
    print("run time {:.0f} s".format(elapsed))

    # Hold the post-processor against the same sample decoded without it
    rounds = len(unsatisfied_off) * ROUNDS
    share_off = sum(unsatisfied_off) / rounds
    share_on = sum(unsatisfied_on) / rounds
    fixed_on = results["fixed"]
    print("  fixed point, post-processor off: {} of {} experiments fail, {} of {} rounds left with "
          "unsatisfied detectors".format(int(fixed_off.sum()), len(fixed_off), sum(unsatisfied_off), rounds))
    print("  fixed point, post-processor on: {} of {} experiments fail, {} of {} rounds left with "
          "unsatisfied detectors".format(int(fixed_on.sum()), len(fixed_on), sum(unsatisfied_on), rounds))
    print("  failing with it off only: {}, with it on only: {}".format(
        int((fixed_off & ~fixed_on).sum()), int((fixed_on & ~fixed_off).sum())))
    if not fixed_on.mean() < fixed_off.mean():
        problems.append("fixed-point failure rate with the post-processor on not below off")
    if not share_on < share_off:
        problems.append("rounds with unsatisfied detectors with the post-processor on not below off")
    summary.append("post-processor on against off, p = {}: fixed failure rate {:.4f} against {:.4f}, "
                   "rounds with unsatisfied detectors {:.4f} against {:.4f} (limit: lower)".format(
                       args.rate, fixed_on.mean(), fixed_off.mean(), share_on, share_off))

    # Compare both models with the post-processor on at its own rate
    print("post-processor accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}".format(
        code.name, args.post_rate, args.experiments, ROUNDS, args.seed))
    rated = code.at_rate(args.post_rate)
    drawn = errors.sample(code, args.post_rate, ROUNDS, args.experiments, args.seed)
    own = {}
    for mode in ("float", "fixed"):
        mode_start = time.time()
        own[mode] = failure_count(rated if mode == "fixed" else code, mode, drawn, args.post_rate, post=True)
        report(mode, own[mode], args.experiments, time.time() - mode_start)
    print("  failing in both models: {}".format(int((own["float"] & own["fixed"]).sum())))
    judge("post-processor on at its own rate", "post-processor own-rate ", args.post_rate, own["fixed"].mean(),
          own["float"].mean(), summary, problems)


def compare_memory3(args, summary, problems):
    """Fixed point against float on the memory-3 code under its circuit-level fault model."""
    code = common.Code(args.memory3_code)
    print("memory-3 accuracy of code {} at p = {}: {} experiments of {} rounds, seed {}, circuit-level faults".format(
        code.name, args.memory3_rate, args.experiments, ROUNDS, args.seed))
    results = run_memory3(code, args.memory3_rate, args.experiments, args.seed)
    print("  failing in both models: {}".format(int((results["float"] & results["fixed"]).sum())))
    judge("memory 3", "memory-3 ", args.memory3_rate, results["fixed"].mean(), results["float"].mean(),
          summary, problems)


def judge(label, kind, rate, fixed_rate, float_rate, summary, problems, own_rate=True):
    """Hold one fixed-point rate against its float rate and return their ratio.

    own_rate says that the rate was picked for this comparison, so the float rate must lie in
    FLOAT_RANGE. A rate fixed elsewhere is taken as it is, and with no failure in either model
    the ratio is undefined and the limit holds as 0 <= 0.
    """
    ratio = failure_ratio(fixed_rate, float_rate)
    if own_rate and not FLOAT_RANGE[0] <= float_rate <= FLOAT_RANGE[1]:
        problems.append("float {}failure rate outside {} to {}".format(kind, *FLOAT_RANGE))
    if fixed_rate == 0 and float_rate == 0:
        ratio_text = "ratio undefined, no failure in either model"
    else:
        ratio_text = "ratio {:.3f}".format(ratio)
        if ratio > RATIO_LIMIT:
            problems.append("{}ratio above {}".format(kind, RATIO_LIMIT))
    summary.append("{}, p = {}: fixed {:.4f} against float {:.4f}, {} (limit {})".format(
        label, rate, fixed_rate, float_rate, ratio_text, RATIO_LIMIT))
    return ratio


def finish(summary, problems, started):
    print("summary")
    for line in summary:
        print("  " + line)
    print("total run time {:.0f} s".format(time.time() - started))
    if problems:
        print("FAIL: " + ", ".join(problems))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
