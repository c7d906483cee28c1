#!/usr/bin/env python3
import argparse
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ldpc_code as lc  # noqa: E402

DEFAULT_SEED = 20251
CANDIDATES = 8192
SWEEPS = 6
MIN_LAYER_GAP = 3
REPAIR_STEPS = 200000

# Gap patterns (cyclic distances between the four layers of a column) of
# which every rotation is used once, so each layer gets 36 circulants. Layers
# sharing a column are at least three apart, so the last write of a column
# has retired long before the next layer that reads it, and the schedule does
# not stall. The parity pattern 6,4,3,3 makes the 16 x 16 parity base matrix
# a circulant of GF(2) rank 15, which is the most that column weight 4 allows.
INFO_PATTERNS = [(7, 3, 3, 3), (6, 4, 3, 3), (6, 3, 4, 3), (6, 3, 3, 4),
                 (5, 5, 3, 3), (5, 4, 4, 3), (5, 4, 3, 4), (5, 3, 4, 4)]
PARITY_PATTERN = (6, 4, 3, 3)


# LAYER SETS

def pattern_layers(pattern, rotation):
    offsets = np.concatenate([[0], np.cumsum(pattern[:-1])])
    return sorted(int(x) for x in (offsets + rotation) % lc.NUM_LAYERS)


def column_layer_sets(rng):
    info_sets = [pattern_layers(p, r) for p in INFO_PATTERNS for r in range(lc.NUM_LAYERS)]
    order = rng.permutation(len(info_sets))
    info_sets = [info_sets[i] for i in order]
    parity_sets = [pattern_layers(PARITY_PATTERN, r) for r in range(lc.PARITY_COLS)]
    return info_sets + parity_sets


# SHIFTS

def column_pairs(shifts, column, layers):
    for ka, kb in itertools.permutations(layers, 2):
        yield ka, kb, (shifts[ka, column] - shifts[kb, column]) % lc.Z


def best_lifting(histogram, layers, candidates, repair=False):
    # Cost of each candidate is the number of 6-cycles it closes, or infinity
    # when it closes a 4-cycle. A repair ranks by the 4-cycles closed first and
    # returns their number.
    spectrum = np.fft.fft(histogram, axis=2)
    cost = np.zeros(len(candidates))
    closed = np.zeros(len(candidates))
    for (a, ka), (b, kb) in itertools.permutations(enumerate(layers), 2):
        difference = (candidates[:, a] - candidates[:, b]) % lc.Z
        closed += histogram[ka, kb, difference]
        for kc in range(lc.NUM_LAYERS):
            if kc not in (ka, kb):
                paths = np.rint(np.fft.ifft(spectrum[kb, kc] * spectrum[kc, ka]).real)
                cost += paths[(-difference) % lc.Z]
    if repair:
        best = int(np.lexsort((cost, closed))[0])
        return candidates[best], closed[best]
    cost[closed > 0] = np.inf
    best = int(np.argmin(cost))
    return candidates[best], cost[best]


def in_four_cycle(histogram, shifts, column, layers):
    return any(histogram[ka, kb, difference] > 1
               for ka, kb, difference in column_pairs(shifts, column, layers))


def repair_four_cycles(shifts, histogram, layer_sets, rng):
    # Below Z = 32 some layer pairs share as many columns as there are shift
    # differences, and the greedy pass can end with no 4-cycle free choice. A
    # column in a 4-cycle is then lifted again, fewest 4-cycles first, until
    # none is left.
    for step in range(REPAIR_STEPS):
        cycled = [column for column in range(lc.NUM_COLS)
                  if in_four_cycle(histogram, shifts, column, layer_sets[column])]
        if not cycled:
            return step
        column = cycled[rng.integers(len(cycled))]
        layers = layer_sets[column]
        candidates = rng.integers(0, lc.Z, size=(CANDIDATES, len(layers)))
        for ka, kb, difference in column_pairs(shifts, column, layers):
            histogram[ka, kb, difference] -= 1
        chosen, _ = best_lifting(histogram, layers, candidates, repair=True)
        shifts[layers, column] = chosen
        for ka, kb, difference in column_pairs(shifts, column, layers):
            histogram[ka, kb, difference] += 1
    raise RuntimeError("4-cycles left after %d repair steps" % REPAIR_STEPS)


def choose_shifts(layer_sets, rng, sweeps):
    # Greedy lifting followed by sweeps that lift each column again against
    # all the others, keeping its current shifts unless a candidate is better.
    histogram = np.zeros((lc.NUM_LAYERS, lc.NUM_LAYERS, lc.Z))
    shifts = np.full((lc.NUM_LAYERS, lc.NUM_COLS), -1, dtype=int)

    for sweep in range(sweeps + 1):
        repair = False
        for column in rng.permutation(lc.NUM_COLS):
            layers = layer_sets[column]
            candidates = rng.integers(0, lc.Z, size=(CANDIDATES, len(layers)))
            if sweep:
                candidates[0] = shifts[layers, column]
                for ka, kb, difference in column_pairs(shifts, column, layers):
                    histogram[ka, kb, difference] -= 1
            chosen, cost = best_lifting(histogram, layers, candidates)
            if not np.isfinite(cost):
                if sweep:
                    raise RuntimeError("no 4-cycle free lifting for column %d" % column)
                chosen, _ = best_lifting(histogram, layers, candidates, repair=True)
                repair = True
            shifts[layers, column] = chosen
            for ka, kb, difference in column_pairs(shifts, column, layers):
                histogram[ka, kb, difference] += 1
        if repair:
            steps = repair_four_cycles(shifts, histogram, layer_sets, rng)
            print("greedy lifting left 4-cycles, repaired in %d steps" % steps)

    return shifts, int(count_six_cycles(histogram, layer_sets))


def count_six_cycles(histogram, layer_sets):
    spectrum = np.fft.fft(histogram, axis=2)
    total = 0
    for ka, kb, kc in itertools.permutations(range(lc.NUM_LAYERS), 3):
        paths = np.fft.ifft(spectrum[kb, kc] * spectrum[kc, ka]).real
        total += np.dot(histogram[ka, kb], np.rint(paths)[(-np.arange(lc.Z)) % lc.Z])
    # A column in three layers closes a trivial 6-cycle with itself
    weights = np.array([len(layers) for layers in layer_sets])
    trivial = (weights * (weights - 1) * (weights - 2)).sum()
    return (total - trivial) / 6


# CHECKS

def four_cycles(base):
    count = 0
    for a, b in itertools.combinations(range(lc.NUM_COLS), 2):
        shared = np.nonzero((base[:, a] >= 0) & (base[:, b] >= 0))[0]
        for ka, kb in itertools.combinations(shared, 2):
            if (base[ka, a] - base[kb, a] - base[ka, b] + base[kb, b]) % lc.Z == 0:
                count += 1
    return count


def lifted_four_cycles(code):
    # two check rows sharing two bits, counted on the lifted graph
    rows = np.sort(np.array(code.check_rows()), axis=1)
    first, second = np.triu_indices(rows.shape[1], 1)
    pairs = (rows[:, first].astype(np.int64) * lc.CODE_BITS + rows[:, second]).ravel()
    return len(pairs) - len(np.unique(pairs))


def parity_rank(shifts):
    dense = np.zeros((lc.NUM_LAYERS * lc.Z, lc.PARITY_COLS * lc.Z), dtype=np.uint8)
    lanes = np.arange(lc.Z)
    for k in range(lc.NUM_LAYERS):
        for column in range(lc.INFO_COLS, lc.NUM_COLS):
            if shifts[k, column] >= 0:
                dense[k * lc.Z + lanes, (column - lc.INFO_COLS) * lc.Z + (lanes + shifts[k, column]) % lc.Z] = 1
    return lc.gf2_rank(lc.pack_rows(dense), dense.shape[1])


# SCHEDULE

def layer_orders(shifts):
    # Inside a layer, columns read again soon by a later layer go first, so
    # their writes retire early, and columns written recently go last.
    layers = []
    present = shifts >= 0
    for k in range(lc.NUM_LAYERS):
        columns = np.nonzero(present[k])[0]
        keys = []
        for column in columns:
            owners = np.nonzero(present[:, column])[0]
            ahead = min((o - k) % lc.NUM_LAYERS for o in owners if o != k)
            behind = min((k - o) % lc.NUM_LAYERS for o in owners if o != k)
            keys.append((ahead - behind, column))
        ordered = np.array([c for _, c in sorted(keys)])
        layers.append((ordered, shifts[k, ordered]))
    return layers


def max_clean_latency(layers):
    latency = 12
    while latency < 200 and max(lc.pipeline_stalls(layers, latency)[1:]) == 0:
        latency += 1
    return latency - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--size", type=int, default=lc.Z, help="circulant size, a power of two")
    parser.add_argument("--out", help="matrix image, by default the one of the size in dv/tests/cases")
    args = parser.parse_args()
    lc.set_circulant(args.size)
    args.out = args.out or lc.MATRIX_IMAGE

    rng = np.random.default_rng(args.seed)
    layer_sets = column_layer_sets(rng)
    for layers in layer_sets:
        gaps = np.diff(layers + [layers[0] + lc.NUM_LAYERS])
        assert gaps.min() >= MIN_LAYER_GAP

    # Parity rank can fall short of 16 Z - 1 for an unlucky lifting
    full_rank = lc.PARITY_COLS * lc.Z - 1
    for attempt in range(20):
        shifts, six_cycles = choose_shifts(layer_sets, rng, SWEEPS)
        rank = parity_rank(shifts)
        print("attempt %d: parity rank %d, 6-cycles %d" % (attempt, rank, six_cycles))
        if rank == full_rank:
            break
    else:
        raise RuntimeError("no lifting with parity rank %d" % full_rank)

    found = four_cycles(shifts)
    if found:
        raise RuntimeError("%d 4-cycles" % found)

    layers = layer_orders(shifts)
    command = "dv/code/gen_code.py --seed %d" % args.seed
    if args.size != 256:
        command += " --size %d" % args.size
    lc.write_image(args.out, layers, "generated by " + command)

    code = lc.Code(args.out)
    assert (code.base_shifts() == shifts).all()
    assert lifted_four_cycles(code) == 0
    ones = np.ones((1, lc.CODE_BITS), dtype=np.uint8)
    assert code.is_codeword(ones).all()

    stalls = lc.pipeline_stalls(code.layers)
    print("edges %d, layer weights %s" % (code.num_edges, sorted({len(c) for c, _ in code.layers})))
    print("lifted 6-cycles %d (x%d lanes)" % (six_cycles, lc.Z))
    print("stall cycles per iteration at write latency 12: %s" % stalls)
    print("largest write latency without stalls: %d" % max_clean_latency(code.layers))
    print("wrote %s" % os.path.relpath(args.out, lc.REPO_ROOT))


if __name__ == "__main__":
    main()
