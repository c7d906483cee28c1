#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "code"))
sys.path.insert(0, HERE)
import ldpc_code as lc  # noqa: E402
import minsum_fixed  # noqa: E402

# OPERATING POINT
OFFSET = 1
LIMIT = 20
PASSES = lc.NUM_LAYERS * LIMIT
CHECK_MAGNITUDE_MAX = 7
APP_MAX = minsum_fixed.APP_MAX
SEED = 4201
TRIALS = 20000  # lanes a search batch
FRAMES = 4

# 3-bit table of every page type, index {H, S1, S2}. Masked bits take LLR zero.
SOFT3 = (7, 3, 2, 1, -7, -3, -2, -1)
HARD = (4, -4)
SOFT2 = (6, 2, -2, -6)
MASKED = None
WEAK_VALUES = (MASKED, MASKED, MASKED, 3, 2, 1, -1, -2, -3, -7)
CLEAN_VALUES = (7, 7, 7, 3, 2, 1, MASKED)

CASES = os.path.join(lc.REPO_ROOT, "dv", "tests", "cases")
FRAMES_PATH = os.path.join(CASES, "flip_frames.hex")
TABLES_PATH = os.path.join(CASES, "flip_tables.hex")


# Random noise on the team's matrix rarely if ever gives a flip after the ending pass, so the
# search runs on its base matrix with every shift zero. Each lane then decodes on its own on the
# base graph, whose 4-cycles let weak columns that share checks hold APPs near zero while the
# window closes.
def zero_shift_code():
    code = lc.Code()
    code.layers = [(columns, np.zeros_like(shifts)) for columns, shifts in code.layers]
    return code


# LANE MODEL
# The specification's layer pass on independent lanes of the base graph, kept running past the
# end of each lane so that the pass after it can be seen.

def compand(values):
    entry = np.asarray(minsum_fixed.SPEC.entry, dtype=np.int16)
    magnitude = np.minimum(np.abs(values), 7)
    return np.where(values < 0, -entry[magnitude], entry[magnitude]).astype(np.int16)


def offset_magnitude(m):
    return np.maximum(m - OFFSET, np.minimum(m, 1))


def run_lanes(layers, channel, passes):
    # channel: (lanes, NUM_COLS) LLRs. Returns ok and flip counts, each (passes, lanes).
    lanes = len(channel)
    edges = sum(len(columns) for columns, _ in layers)
    start = np.cumsum([0] + [len(columns) for columns, _ in layers])
    first_touch = []
    seen = set()
    for columns, _ in layers:
        first_touch.append(np.array([int(c) not in seen for c in columns]))
        seen.update(int(c) for c in columns)

    entry = compand(channel)
    app = np.zeros_like(entry)
    min1 = np.zeros((lanes, lc.NUM_LAYERS), dtype=np.int16)
    min2 = np.zeros_like(min1)
    index = np.zeros_like(min1)
    product = np.zeros((lanes, lc.NUM_LAYERS), dtype=bool)
    signs = np.zeros((lanes, edges), dtype=bool)
    ok = np.zeros((passes, lanes), dtype=bool)
    flips = np.zeros((passes, lanes), dtype=np.int16)
    rows = np.arange(lanes)

    for t in range(passes):
        k = t % lc.NUM_LAYERS
        columns = layers[k][0]
        edge = np.arange(start[k], start[k + 1])
        position = np.arange(len(columns))[None, :]

        # inputs and old messages
        a = app[:, columns].copy()
        if t < lc.NUM_LAYERS:
            a[:, first_touch[k]] = entry[:, columns[first_touch[k]]]
            r_old = np.zeros_like(a)
        else:
            at_index = position == index[:, k:k + 1]
            m = offset_magnitude(np.where(at_index, min2[:, k:k + 1], min1[:, k:k + 1]))
            r_old = np.where(signs[:, edge], -m, m)

        # check node with self-correction
        q = np.clip(a - r_old, -APP_MAX, APP_MAX)
        q_magnitude = np.minimum(np.abs(q), CHECK_MAGNITUDE_MAX)
        q_sign = q < 0
        if t >= lc.NUM_LAYERS:
            old_hd = product[:, k:k + 1] ^ signs[:, edge]
            nonzero = np.where(at_index, min1[:, k:k + 1] > 0, min2[:, k:k + 1] > 0)
            q_magnitude = np.where(nonzero & (q_sign != old_hd), 0, q_magnitude)
        new_index = np.argmin(q_magnitude, axis=1)
        new_min1 = q_magnitude[rows, new_index]
        new_min2 = np.where(position == new_index[:, None], CHECK_MAGNITUDE_MAX, q_magnitude).min(axis=1)
        new_product = np.bitwise_xor.reduce(q_sign, axis=1)

        # write-back
        m = offset_magnitude(np.where(position == new_index[:, None], new_min2[:, None], new_min1[:, None]))
        r_sign = new_product[:, None] ^ q_sign
        updated = np.clip(q + np.where(r_sign, -m, m), -APP_MAX, APP_MAX)
        app[:, columns] = updated
        signs[:, edge] = r_sign
        min1[:, k] = new_min1
        min2[:, k] = new_min2
        index[:, k] = new_index
        product[:, k] = new_product

        a_hard = a < 0
        flips[t] = ((updated < 0) != a_hard).sum(axis=1)
        ok[t] = ~np.bitwise_xor.reduce(a_hard, axis=1) & (flips[t] == 0)
    return ok, flips, app < 0


def end_passes(ok):
    # first pass that closes a window of 16 ok passes, -1 for none
    run = np.zeros(ok.shape[1], dtype=int)
    end = np.full(ok.shape[1], -1)
    for t in range(ok.shape[0]):
        run = np.where(ok[t], run + 1, 0)
        end[(run >= lc.NUM_LAYERS) & (end < 0)] = t
    return end


# SEARCH

def draw(rng, values, count):
    picks = rng.integers(len(values), size=count)
    return [values[p] for p in picks]


def llr_of(values):
    return np.array([0 if v is MASKED else v for v in values], dtype=np.int16)


def search(layers, rng, wanted):
    # A trial is one lane whose correct bits read +7 and a few bits weak, wrong or masked. It is
    # kept when it ends early on the all-zero word and its next pass flips, at most one for each
    # layer position of the end.
    found = {}
    batch = 0
    while len(found) < wanted:
        patterns = []
        channel = np.full((TRIALS, lc.NUM_COLS), 7, dtype=np.int16)
        for i in range(TRIALS):
            columns = rng.choice(lc.NUM_COLS, int(rng.integers(2, 16)), replace=False)
            values = draw(rng, WEAK_VALUES, len(columns))
            patterns.append(dict(zip(columns.tolist(), values)))
            channel[i, columns] = llr_of(values)
        ok, flips, _ = run_lanes(layers, channel, PASSES + 1)
        end = end_passes(ok[:PASSES])
        reached = np.nonzero((end >= 0) & (end < PASSES - 1))[0]
        reached = reached[flips[end[reached] + 1, reached] > 0]
        for i in reached:
            position = int(end[i]) % lc.NUM_LAYERS
            if position in found:
                continue
            _, _, word = run_lanes(layers, channel[i:i + 1], int(end[i]) + 1)
            if word.any():
                continue
            found[position] = (patterns[i], int(end[i]), int(flips[end[i] + 1, i]))
        print("batch %d: %d lanes, %d reach the case, %d layer positions found"
              % (batch, TRIALS, len(reached), len(found)))
        batch += 1
    return [found[p] for p in sorted(found)[:wanted]]


# FRAMES

def table_index(value, rng):
    # 3-bit read planes {H, S1, S2} that map to value, random planes for a masked bit
    if value is MASKED:
        return int(rng.integers(8)), 1
    return SOFT3.index(value), 0


def build_frame(pattern, rng):
    # The pattern goes into a few lanes. The other lanes read correct values only, so they never
    # have odd parity or a flip, and the frame ends exactly when the pattern does.
    lanes = set(rng.choice(lc.Z, int(rng.integers(1, 17)), replace=False).tolist())
    values = [[None] * lc.Z for _ in range(lc.NUM_COLS)]
    for c in range(lc.NUM_COLS):
        clean = draw(rng, CLEAN_VALUES, lc.Z)
        for j in range(lc.Z):
            values[c][j] = clean[j]
            if j in lanes:
                values[c][j] = pattern.get(c, 7)
    planes = np.zeros((4, lc.NUM_COLS, lc.Z), dtype=np.uint8)
    channel = np.zeros((lc.NUM_COLS, lc.Z), dtype=np.int16)
    for c in range(lc.NUM_COLS):
        for j in range(lc.Z):
            index, masked = table_index(values[c][j], rng)
            planes[0, c, j] = index >> 2
            planes[1, c, j] = (index >> 1) & 1
            planes[2, c, j] = index & 1
            planes[3, c, j] = masked
            channel[c, j] = 0 if masked else SOFT3[index]
    return sorted(lanes), planes.reshape(4, lc.CODE_BITS), channel


def check_frame(code, channel, end):
    # The whole frame on the lane model and on the FER study's decoder with the same matrix.
    ok, lane_flips, _ = run_lanes(code.layers, channel.T, end + 2)
    frame_ok = ok.all(axis=1)
    run = 0
    frame_end = -1
    for t in range(end + 1):
        run = run + 1 if frame_ok[t] else 0
        if run >= lc.NUM_LAYERS:
            frame_end = t
            break
    if frame_end != end or lane_flips[end + 1].sum() == 0:
        raise RuntimeError("frame ends at pass %d, its pattern at %d" % (frame_end, end))
    word, success, iterations = minsum_fixed.LayeredMinSum(code).decode(
        channel.reshape(1, -1), OFFSET, LIMIT, True)
    if not success[0] or iterations[0] != end // lc.NUM_LAYERS + 1 or word.any():
        raise RuntimeError("the FER decoder disagrees on a frame ending at pass %d" % end)
    return int(lane_flips[end + 1].sum())


def table_word(entries):
    word = 0
    for i, value in enumerate(entries):
        word |= (int(value) & 0xF) << (4 * i)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    code = zero_shift_code()
    rng = np.random.default_rng(args.seed)
    cases = search(code.layers, rng, FRAMES)

    with open(TABLES_PATH, "w") as handle:
        handle.write("// generated by dv/fer/flip_frames.py, the same tables for every page type\n")
        for _ in range(4):
            for entries in (HARD, SOFT2, SOFT3):
                handle.write("%08x\n" % table_word(entries))

    with open(FRAMES_PATH, "w") as handle:
        handle.write("// generated by dv/fer/flip_frames.py --seed %d (matrix %s with every shift zero, "
                     "offset %d, limit %d, tables of flip_tables.hex)\n" % (args.seed, code.digest, OFFSET, LIMIT))
        handle.write("// per frame the H, S1, S2 and M planes, 144 lines each, of the all-zero word\n")
        for pattern, end, _ in cases:
            lanes, planes, channel = build_frame(pattern, rng)
            flips = check_frame(code, channel, end)
            weak = ", ".join("%d %s" % (c, "masked" if v is MASKED else v) for c, v in sorted(pattern.items()))
            handle.write("// ends at pass %d, the next pass flips %d decisions, lanes %s hold columns %s\n"
                         % (end, flips, " ".join(map(str, lanes)), weak))
            lc.write_blocks(handle, planes)
            print("frame ending at pass %d: %d flips in the next pass, pattern in %d lanes"
                  % (end, flips, len(lanes)))


if __name__ == "__main__":
    main()
