#!/usr/bin/env python3
# Sliding-window decoder model
"""Independent NumPy model of the decoder's sequential schedule.

Every slot is a shift, then phase A and phase B, each running processors 0 to
3 in turn over their layers (block rows ascending, check offsets 1, 0, 2 in
phase A and 2, 1, 0 in phase B), then the commit of the round at position 11
with its residual, folds and observable flips. A check round at position p
sees variable positions p to p + 3 through H0 to H3, and the commit folds
H1, H2 and H3 of the retiring round into positions 10, 9 and 8 before the
next shift. Two modes share the schedule:

    fixed  the integer arithmetic of the hardware, bit for bit
    float  no quantization or saturation, normalization norm/8, priors
           ln((1 - p) / p), memory strength g/8

In float mode the check node starts from an unbounded magnitude (1e6), which
stands in for infinity on a check with a single live edge.

In a soft round that is not final, a measurement variable takes the prior of
its own bin at the block's FRESH read (the 6-bit soft prior table in fixed
mode, the bin's exact log-likelihood ratio in float mode), and its block
takes no memory refresh afterwards.

With the post-processor on (the code file's "post" settings, or the post
argument), a committed side with a nonzero residual is post-processed. Its
candidates are the round's variables with an H0 entry on a check of the
residual (no measurement variables in a final round), taken by level and
then by index in fixed mode, where the level counts the thresholds that |P|
reaches, and by exact |P| and then by index in float mode. At most the first
POST_CANDIDATES are reduced against a basis over GF(2), and the side is
solved as soon as the residual lies in the span of the basis. A solved side
commits e ^ d with a zero residual, and the folds of d through H1 to H3 land
between phase A and phase B of the next slot, under the live rule taken
after that slot's shift.

The model runs a batch of streams that share one round pattern (all flags
equal), so an accuracy run decodes thousands of experiments at once. Every run
checks the residual invariant per experiment: the detection events equal
H0 e(t) ^ H1 e(t-1) ^ H2 e(t-2) ^ H3 e(t-3) ^ residual(t) over the committed
faults.
A stimulus run also decodes the stream a second time with idle slots between
experiments and requires the same results.

An expected-output file (.exp) holds one committed round a line:

    exp seq first final faults_x faults_z residual_x residual_z flips_x flips_z frame_x frame_z

with exp and seq as four hexadecimal digits, faults as 60 hexadecimal digits
(240 variables, bit c*16 + lane), residuals as 20 and flips and frames as 4.

Usage: cq_decoder.py --code CODE.json --stim STREAM.stim [--mode fixed|float] [--output FILE.exp]
"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

import cq_common as common
import cq_errors as errors
from cq_common import CHECKS, CIRC, DATA_BLOCKS, DATA_VARS, NUM_OBS, NUM_SIDES, VARS, WINDOW

FRESH = 0
STALE = 1
CURRENT = 2

PHASE_OFFSETS = ((1, 0, 2), (2, 1, 0))
POST_CANDIDATES = 32
POST_THRESHOLDS = (4, 8, 16)
FLOAT_START = 1.0e6
LANES = np.arange(CIRC)


class WindowModel:
    """Window of twelve positions with per-slot banks, batched over streams."""

    def __init__(self, code, mode, batch, rate=None, post=None):
        self.code = code
        self.mode = mode
        self.batch = batch
        self.fixed = mode == "fixed"
        dtype = np.int32 if self.fixed else np.float64
        self.dtype = dtype

        # Settings
        if self.fixed:
            self.prior = np.stack([np.repeat(code.prior_fixed(side), CIRC) for side in range(NUM_SIDES)])
            self.strength = [int(g) for g in code.strength]
            self.soft_prior = np.stack([code.soft_prior_fixed(side) for side in range(NUM_SIDES)]).astype(dtype)
            self.start = common.MAG_MAX
        else:
            self.prior = np.stack([np.repeat(code.prior_float(side, rate), CIRC) for side in range(NUM_SIDES)])
            self.strength = [g / 8.0 for g in code.strength]
            self.soft_prior = np.stack([code.soft_prior_float(side, rate) for side in range(NUM_SIDES)])
            self.start = FLOAT_START
        self.norm = code.norm
        self.live_cache = {}

        # Post-processor settings, H0 columns as integers over the checks, and its figures
        self.post_enable = code.post_enable if post is None else bool(post)
        self.thresholds = code.post_thresholds
        self.columns = [[int(common.to_hex(code.h[side, 0][:, v], 20), 16) for v in range(VARS)]
                        for side in range(NUM_SIDES)]
        self.owed = None
        self.post_processed = 0
        self.unsolved = 0

        # Banks per side and slot
        shape = (NUM_SIDES, WINDOW, batch)
        self.post = np.zeros(shape + (VARS,), dtype=dtype)
        self.chan = np.zeros(shape + (VARS,), dtype=dtype)
        self.syn = np.zeros(shape + (CHECKS,), dtype=np.uint8)
        self.bins = np.zeros(shape + (common.MEAS_VARS,), dtype=np.uint8)
        self.min1 = np.zeros(shape + (common.BLOCK_ROWS, CIRC), dtype=dtype)
        self.min2 = np.zeros(shape + (common.BLOCK_ROWS, CIRC), dtype=dtype)
        self.index = np.zeros(shape + (common.BLOCK_ROWS, CIRC), dtype=np.int32)
        self.signs = np.zeros(shape + (common.BLOCK_ROWS, common.LAYER_MAX, CIRC), dtype=bool)
        self.parity = np.zeros(shape + (common.BLOCK_ROWS, CIRC), dtype=bool)
        self.block_state = np.full((NUM_SIDES, WINDOW, common.COL_BLOCKS), FRESH, dtype=np.int8)
        self.row_fresh = np.ones((NUM_SIDES, WINDOW, common.BLOCK_ROWS), dtype=bool)
        self.window = [None] * WINDOW
        self.arrivals = 0
        self.frame = np.zeros((batch, NUM_SIDES, NUM_OBS), dtype=np.uint8)
        self.h = code.h.astype(np.int32)
        self.obs = code.obs.astype(np.int32)

    def saturate(self, value, limit):
        return np.clip(value, -limit, limit) if self.fixed else value

    # Shift one round or an empty round into position 0
    def shift(self, entry, events=None, bins=None):
        slot = self.arrivals % WINDOW
        self.arrivals += 1
        current = self.block_state == CURRENT
        self.block_state[current] = STALE
        self.block_state[:, slot, :] = FRESH
        self.row_fresh[:, slot, :] = True
        self.bins[:, slot] = 0
        if entry is None:
            self.syn[:, slot] = 0
            self.window = [None] + self.window[:-1]
        else:
            self.syn[:, slot] = np.moveaxis(events, 1, 0)
            if entry.get("soft"):
                self.bins[:, slot] = np.moveaxis(bins, 1, 0) & common.BIN_MASK
            self.window = [dict(entry, slot=slot)] + self.window[:-1]
        self.live_cache = {}

    def first_between(self, low, high):
        return any(self.window[p] is not None and self.window[p]["first"] for p in range(low, high))

    def live_entries(self, side, position, row):
        """Live (entry, column block, shift, variable position) of one layer."""
        key = (side, position, row)
        if key in self.live_cache:
            return self.live_cache[key]
        live = []
        check = self.window[position]
        if check is not None and check["valid"]:
            for entry, (coupling, block, shift) in enumerate(self.code.rows[side][row]):
                target = position + coupling
                if target > WINDOW - 1:
                    continue
                variable = self.window[target]
                if variable is None or not variable["valid"]:
                    continue
                if self.first_between(position, target):
                    continue
                if variable["final"] and block >= DATA_BLOCKS:
                    continue
                live.append((entry, block, shift, target))
        self.live_cache[key] = live
        return live

    # Read a column block once per slot
    def touch(self, side, slot, block, position):
        state = self.block_state[side, slot, block]
        if state == CURRENT:
            return
        columns = slice(block * CIRC, (block + 1) * CIRC)
        prior = self.prior[side, columns]
        owner = self.window[position]
        soft = block >= DATA_BLOCKS and owner.get("soft", False) and not owner["final"]
        if state == FRESH:
            if soft:
                nibbles = (block - DATA_BLOCKS) * CIRC + LANES
                prior = self.soft_prior[side][self.bins[side, slot][:, nibbles]]
            self.post[side, slot][:, columns] = prior
            self.chan[side, slot][:, columns] = prior

        # Refresh the memory term, except on a soft round's measurement block, whose L keeps its bin's prior
        elif not soft:
            post = self.post[side, slot][:, columns]
            chan = self.chan[side, slot][:, columns]
            strength = self.strength[position]
            if self.fixed:
                anchored = self.saturate(post, common.PRIOR_MAX)
                refreshed = self.saturate(prior + ((strength * (anchored - prior)) >> 3), common.PRIOR_MAX)
            else:
                refreshed = prior + strength * (post - prior)
            self.post[side, slot][:, columns] = self.saturate(post - chan + refreshed, common.POST_MAX)
            self.chan[side, slot][:, columns] = refreshed
        self.block_state[side, slot, block] = CURRENT

    def scale(self, magnitude):
        if self.fixed:
            return np.minimum((magnitude * self.norm) >> 3, common.MAG_MAX)
        return magnitude * (self.norm / 8.0)

    # Run one layer: one block row of one check round on one side
    def layer(self, side, position, row):
        live = self.live_entries(side, position, row)
        if not live:
            return
        check_slot = self.window[position]["slot"]
        entries = np.array([item[0] for item in live])

        # Read and rotate the variables
        columns = []
        gathered = []
        for entry, block, shift, target in live:
            slot = self.window[target]["slot"]
            self.touch(side, slot, block, target)
            column = block * CIRC + (LANES + shift) % CIRC
            columns.append((slot, column))
            gathered.append(self.post[side, slot][:, column])
        post = np.stack(gathered, axis=1)

        # Form the old check messages
        if self.row_fresh[side, check_slot, row]:
            old = np.zeros_like(post)
        else:
            min1 = self.min1[side, check_slot][:, row]
            min2 = self.min2[side, check_slot][:, row]
            index = self.index[side, check_slot][:, row]
            sign = self.parity[side, check_slot][:, row][:, None, :] ^ self.signs[side, check_slot][:, row][:, entries, :]
            magnitude = np.where(index[:, None, :] == entries[None, :, None], min2[:, None, :], min1[:, None, :])
            old = np.where(sign, -magnitude, magnitude)
        v2c = self.saturate(post - old, common.POST_MAX)
        magnitude = np.abs(v2c)
        if self.fixed:
            magnitude = np.minimum(magnitude, common.MAG_MAX)
        negative = v2c < 0

        # Track two minima, the first index of the smallest, signs and parity
        smallest = np.argmin(magnitude, axis=1)
        min1 = np.take_along_axis(magnitude, smallest[:, None, :], axis=1)[:, 0, :]
        if len(live) > 1:
            rest = magnitude.copy()
            np.put_along_axis(rest, smallest[:, None, :], self.start * 2, axis=1)
            min2 = np.minimum(rest.min(axis=1), self.start)
        else:
            min2 = np.full_like(min1, self.start)
        if self.fixed:
            index = np.where(min1 < common.MAG_MAX, entries[smallest], 0)
        else:
            index = entries[smallest]
        min1 = self.scale(min1)
        min2 = self.scale(min2)
        syndrome = self.syn[side, check_slot][:, row * CIRC:(row + 1) * CIRC].astype(bool)
        parity = np.logical_xor.reduce(negative, axis=1) ^ syndrome

        # Store the compressed message
        signs = np.zeros((self.batch, common.LAYER_MAX, CIRC), dtype=bool)
        signs[:, entries, :] = negative
        self.min1[side, check_slot][:, row] = min1
        self.min2[side, check_slot][:, row] = min2
        self.index[side, check_slot][:, row] = index
        self.signs[side, check_slot][:, row] = signs
        self.parity[side, check_slot][:, row] = parity
        self.row_fresh[side, check_slot, row] = False

        # Write back in table order
        magnitude = np.where(index[:, None, :] == entries[None, :, None], min2[:, None, :], min1[:, None, :])
        new = np.where(parity[:, None, :] ^ negative, -magnitude, magnitude)
        updated = self.saturate(v2c + new, common.POST_MAX)
        for number, (slot, column) in enumerate(columns):
            self.post[side, slot][:, column] = updated[:, number, :]

    def run_phase(self, phase):
        for processor in range(common.NUM_PROC):
            side = (processor % 2) ^ phase
            for row in range(self.code.block_rows):
                for offset in PHASE_OFFSETS[phase]:
                    self.layer(side, common.SPAN * processor + offset, row)

    # Commit the round at position 11
    def commit(self):
        retiring = self.window[WINDOW - 1]
        if retiring is None or not retiring["valid"]:
            return None
        slot = retiring["slot"]
        faults = np.zeros((self.batch, NUM_SIDES, VARS), dtype=np.uint8)
        residual = np.zeros((self.batch, NUM_SIDES, CHECKS), dtype=np.uint8)
        flips = np.zeros((self.batch, NUM_SIDES, NUM_OBS), dtype=np.uint8)
        processed = np.zeros((self.batch, NUM_SIDES), dtype=bool)
        unsolved = np.zeros((self.batch, NUM_SIDES), dtype=bool)
        owed = np.zeros((self.batch, NUM_SIDES, VARS), dtype=np.int32)
        for side in range(NUM_SIDES):
            read = np.repeat(self.block_state[side, slot] != FRESH, CIRC)
            fault = ((self.post[side, slot] < 0) & read).astype(np.int32)
            side_residual = self.syn[side, slot] ^ ((fault @ self.h[side, 0].T) % 2).astype(np.uint8)
            for coupling in range(1, common.COUPLINGS):
                target = WINDOW - 1 - coupling
                receiver = self.window[target]
                if receiver is None or not receiver["valid"] or self.first_between(target, WINDOW - 1):
                    continue
                self.syn[side, receiver["slot"]] ^= ((fault @ self.h[side, coupling].T) % 2).astype(np.uint8)

            # Post-process the residual; the correction's folds wait for the next slot
            if self.post_enable:
                owed[:, side], processed[:, side], unsolved[:, side] = self.post_process(
                    side, slot, retiring["final"], fault, side_residual, read)
            faults[:, side] = fault
            residual[:, side] = side_residual
            flips[:, side] = (fault[:, :DATA_VARS] @ self.obs[side].T) % 2
        if owed.any():
            self.owed = owed
        if retiring["first"]:
            self.frame[:] = 0
        self.frame ^= flips
        return {
            "exp": retiring["exp"],
            "seq": retiring["seq"],
            "first": retiring["first"],
            "final": retiring["final"],
            "faults": faults,
            "residual": residual,
            "flips": flips,
            "frame": self.frame.copy(),
            "post_processed": processed,
            "unsolved": unsolved,
        }

    def slot(self, entry, events=None, bins=None):
        self.shift(entry, events, bins)
        self.run_phase(0)
        self.fold_correction()
        self.run_phase(1)
        return self.commit()

    # Fold the correction of the round that left at this shift, one position older than at its commit
    def fold_correction(self):
        if self.owed is None:
            return
        owed = self.owed
        self.owed = None
        for coupling in range(1, common.COUPLINGS):
            target = WINDOW - coupling
            receiver = self.window[target]
            if receiver is None or not receiver["valid"] or self.first_between(target, WINDOW):
                continue
            for side in range(NUM_SIDES):
                self.syn[side, receiver["slot"]] ^= ((owed[:, side] @ self.h[side, coupling].T) % 2).astype(np.uint8)

    def order_keys(self, posterior):
        """Sort keys of one side's variables before the index: level in fixed mode, |P| in float mode."""
        magnitude = np.abs(posterior)
        if not self.fixed:
            return magnitude
        return sum((magnitude >= threshold).astype(np.int32) for threshold in self.thresholds)

    def solve(self, side, residual, keys, variables):
        """Ordered elimination of one residual; the correction as a variable list, or None if unsolved."""
        columns = self.columns[side]
        target = int(common.to_hex(residual, 20), 16)
        candidates = [v for v in range(variables) if columns[v] & target]
        candidates.sort(key=lambda v: (keys[v], v))
        basis = {}
        reduced = target
        members = 0
        for variable in candidates[:POST_CANDIDATES]:
            vector = columns[variable]
            combined = 1 << variable
            for pivot, (row, row_members) in basis.items():
                if vector >> pivot & 1:
                    vector ^= row
                    combined ^= row_members
            if vector == 0:
                continue
            pivot = (vector & -vector).bit_length() - 1
            for other, (row, row_members) in list(basis.items()):
                if row >> pivot & 1:
                    basis[other] = (row ^ vector, row_members ^ combined)
            if reduced >> pivot & 1:
                reduced ^= vector
                members ^= combined
            basis[pivot] = (vector, combined)
            if reduced == 0:
                return [v for v in range(VARS) if members >> v & 1]
        return None

    def post_process(self, side, slot, final, fault, residual, read):
        """Post-process the nonzero residuals of one side in place and return the corrections."""
        correction = np.zeros_like(fault)
        processed = np.zeros(self.batch, dtype=bool)
        unsolved = np.zeros(self.batch, dtype=bool)
        variables = DATA_VARS if final else VARS
        for stream in np.flatnonzero(residual.any(axis=1)):
            processed[stream] = True
            posterior = np.where(read, self.post[side, slot][stream], 0)
            chosen = self.solve(side, residual[stream], self.order_keys(posterior), variables)
            if chosen is None:
                unsolved[stream] = True
                continue
            correction[stream, chosen] = 1
        fault ^= correction
        residual[processed & ~unsolved] = 0
        self.post_processed += int(processed.sum())
        self.unsolved += int(unsolved.sum())
        return correction, processed, unsolved

    def window_busy(self):
        return any(position is not None and position["valid"] for position in self.window)


def ingest(stream):
    """Detection events and experiment numbers from raw syndrome rounds."""
    rounds = []
    experiment = 0xFFFF
    previous = None
    expected_seq = None
    for seq, first, final, syndromes, bins in stream:
        if first:
            experiment = (experiment + 1) & 0xFFFF
            previous = np.zeros_like(syndromes)
        elif previous is None or seq != expected_seq:
            sys.exit("stream breaks at seq {:04x}: the model covers valid streams only".format(seq))
        events = syndromes ^ previous
        rounds.append(({"valid": True, "first": bool(first), "final": bool(final), "soft": bins is not None,
                        "exp": experiment, "seq": seq}, events, bins))
        previous = None if final else syndromes
        expected_seq = (seq + 1) & 0xFFFF
    return rounds


def decode_stream(code, mode, rounds, idle_between=0):
    """Decode one stream, with idle slots after every final round if asked."""
    model = WindowModel(code, mode, 1)
    records = []
    for entry, events, bins in rounds:
        record = model.slot(entry, events[None, ...], None if bins is None else bins[None, ...])
        if record:
            records.append(record)
        if entry["final"]:
            for _ in range(idle_between):
                record = model.slot(None)
                if record:
                    records.append(record)
    if rounds and not rounds[-1][0]["final"]:
        print("warning: the stream ends without a final round, flushing anyway")
    while model.window_busy():
        record = model.slot(None)
        if record:
            records.append(record)
    return records


def check_invariant(code, events, faults, residual):
    """Per experiment, events == sum over k of Hk e(t-k), XOR residual; arrays [E, R, side, ...]."""
    rounds = events.shape[1]
    expected = residual.astype(np.int32).copy()
    h = code.h.astype(np.int32)
    for side in range(NUM_SIDES):
        for coupling in range(common.COUPLINGS):
            if rounds <= coupling:
                continue
            product = np.einsum("erv,cv->erc", faults[:, : rounds - coupling, side].astype(np.int32), h[side, coupling])
            expected[:, coupling:, side] ^= product % 2
    mismatches = int(np.count_nonzero(expected != events))
    return mismatches


def group_experiments(rounds, records):
    """Events, faults and residuals per experiment, in stream order."""
    groups = []
    committed = {}
    for record in records:
        committed.setdefault(record["exp"], []).append(record)
    current = []
    for entry, events, _ in rounds:
        current.append((entry, events))
        if entry["final"]:
            groups.append(current)
            current = []
    result = []
    for group in groups:
        experiment = group[0][0]["exp"]
        done = committed.get(experiment, [])
        if [r["seq"] for r in done] != [entry["seq"] for entry, _ in group]:
            sys.exit("experiment {} committed rounds {} instead of {}".format(
                experiment, [r["seq"] for r in done], [entry["seq"] for entry, _ in group]))
        events = np.stack([events for _, events in group])[None]
        faults = np.stack([r["faults"][0] for r in done])[None]
        residual = np.stack([r["residual"][0] for r in done])[None]
        result.append((experiment, events, faults, residual, done[-1]["frame"][0]))
    return result


def format_record(record):
    faults = record["faults"][0]
    residual = record["residual"][0]
    return "{:04x} {:04x} {} {} {} {} {} {} {} {} {} {}".format(
        record["exp"], record["seq"], int(record["first"]), int(record["final"]),
        common.to_hex(faults[0], 60), common.to_hex(faults[1], 60),
        common.to_hex(residual[0], 20), common.to_hex(residual[1], 20),
        common.to_hex(record["flips"][0, 0], 4), common.to_hex(record["flips"][0, 1], 4),
        common.to_hex(record["frame"][0, 0], 4), common.to_hex(record["frame"][0, 1], 4))


def read_truth(path):
    truth = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 8 and words[1] == "experiment" and words[3] == "flips":
                truth.append((int(words[5], 16), int(words[7], 16)))
    return truth


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", required=True)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--mode", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--output", help="expected-output file (default in the build folder)")
    args = parser.parse_args()
    started = time.time()

    # Decode the stream
    code = common.Code(args.code)
    stream = errors.read_stim(args.stim)
    rounds = ingest(stream)
    soft_rounds = sum(1 for entry, _, _ in rounds if entry["soft"])
    print("decoding {} rounds ({} soft) of {} with code {} in {} mode".format(
        len(rounds), soft_rounds, args.stim, code.name, args.mode))
    records = decode_stream(code, args.mode, rounds)
    print("  {} rounds committed".format(len(records)))
    if code.post_enable:
        print("  post-processor on: {} sides post-processed, {} of them unsolved".format(
            sum(int(r["post_processed"].sum()) for r in records), sum(int(r["unsolved"].sum()) for r in records)))

    # Check the residual invariant per experiment
    failures = 0
    truth = read_truth(args.stim)
    for number, (experiment, events, faults, residual, frame) in enumerate(group_experiments(rounds, records)):
        mismatches = check_invariant(code, events, faults, residual)
        frame_text = "x {} z {}".format(common.to_hex(frame[0], 4), common.to_hex(frame[1], 4))
        verdict = ""
        if number < len(truth):
            correct = (int(common.to_hex(frame[0], 4), 16), int(common.to_hex(frame[1], 4), 16)) == truth[number]
            verdict = ", matches the true flips" if correct else ", differs from the true flips"
        print("  experiment {:04x}: {} rounds, invariant {}, frame {}{}, residual weight {}".format(
            experiment, events.shape[1], "holds" if mismatches == 0 else "FAILS ({} bits)".format(mismatches),
            frame_text, verdict, int(residual.sum())))
        failures += mismatches != 0

    # Decode again with idle slots between experiments
    spaced = decode_stream(code, args.mode, rounds, idle_between=3)
    same = [format_record(r) for r in spaced] == [format_record(r) for r in records]
    print("  idle slots between experiments leave the results {}".format("unchanged" if same else "CHANGED"))
    failures += not same

    # Write the expected output
    output = Path(args.output) if args.output else common.BUILD / "{}_{}.exp".format(Path(args.stim).stem, args.mode)
    output.parent.mkdir(parents=True, exist_ok=True)
    with open(output, "w") as handle:
        common.write_comment_header(
            handle, "Expected committed rounds for {}".format(Path(args.stim).name),
            "python3 dv/scripts/cq_decoder.py --code {} --stim {} --mode {}".format(args.code, args.stim, args.mode),
            ["columns: exp seq first final faults_x faults_z residual_x residual_z flips_x flips_z frame_x frame_z"])
        for record in records:
            handle.write(format_record(record) + "\n")
    print("  wrote {} in {:.1f} s".format(output, time.time() - started))
    if failures:
        print("FAIL: {} checks failed".format(failures))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
