#!/usr/bin/env python3
import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "code"))
sys.path.insert(0, HERE)
import bp_float  # noqa: E402
import channel as ch  # noqa: E402
import encode  # noqa: E402
import ldpc_code as lc  # noqa: E402
import minsum_fixed  # noqa: E402

# OPERATING POINT
CELL = ch.TLC
PAGE = 1  # middle
MODE = ch.READ_SOFT3
LIMIT = 20
FRAMES = 1000
STUDY_SEED = 7001  # sweep and fixed-point study
FRAME_SEED = 7002  # frames for the RTL run
OPERATING_WEAR = 3.46
LLR_SCALE = 1.5  # tables of the earlier studies, rounded to the channel LLR
APP_SCALE = 1.375  # tables of the specification, companded entries in APP LSBs per LLR unit
OFFSET = 1

SWEEP_WEARS = (3.30, 3.40, 3.43, 3.44, 3.45, 3.46, 3.47, 3.48, 3.50, 3.55)
STUDY_SCALES = (0.5, 0.625, 0.75, 1.0, 1.25, 1.5, 1.75, 2.0)
STUDY_OFFSETS = (0, 1, 2, 3)

# Arithmetic variants at the operating point: (arithmetic, 3-bit table for H = 0, offset)
VARIANTS = (
    ("offset min-sum", (7, 6, 3, 1), 1),
    ("offset min-sum", (7, 4, 3, 1), 1),
    ("floor 1", (7, 4, 3, 1), 1),
    ("shift", (7, 4, 2, 1), 1),
    ("shift", (6, 3, 2, 1), 1),
    ("shift", (5, 3, 2, 1), 1),
    ("shift", (5, 3, 2, 1), 2),
    ("shift, floor 1", (5, 3, 2, 1), 1),
    ("companded", (6, 4, 3, 1), 1),
    ("companded, floor 1", (6, 4, 3, 1), 1),
    ("companded, floor 1", (6, 5, 3, 1), 1),
    ("companded, floor 1, self-corrected", (6, 4, 3, 1), 1),
    ("companded, floor 1, self-corrected, magnitude 7", (6, 4, 3, 1), 1),
)

# Frames at the operating point that the arithmetic with check-node magnitudes of 15 ended on the
# complement of the word sent: (seed, frame)
MISCORRECTION_FRAMES = ((7002, 552), (7002, 604), (7001, 804))

BUILD_FER = os.path.join(lc.REPO_ROOT, "build", "fer")
LLR_TABLES = os.path.join(lc.REPO_ROOT, "dv", "tests", "cases", "llr_tables.hex")
MISCORRECTION_CASES = os.path.join(lc.REPO_ROOT, "dv", "tests", "cases", "miscorrection_frames.hex")
BATCH = 25


# FRAME GENERATION

def make_frames(seed, first, count, wear, encoder):
    # Data and noise of frame n come from streams seeded by (seed, n), so a
    # frame does not depend on the batching and only its sigma follows wear.
    info = np.zeros((count, lc.INFO_BITS), dtype=np.uint8)
    for i in range(count):
        info[i] = encode.random_info(np.random.default_rng([seed, first + i, 0]), 1)[0]
    words = encoder.encode(info)
    planes = np.zeros((3, count, lc.CODE_BITS), dtype=np.uint8)
    for i in range(count):
        rng = np.random.default_rng([seed, first + i, 1])
        planes[:, i] = ch.transmit(CELL, PAGE, words[i], wear, rng)
    return words, planes


# WORKERS

_state = {}


def _worker_init():
    code = lc.Code()
    _state["code"] = code
    _state["encoder"] = encode.Encoder(code)
    _state["float"] = bp_float.FloodingDecoder(code)
    _state["fixed"] = minsum_fixed.LayeredMinSum(code)


def _float_batch(task):
    seed, first, count, wear = task
    words, planes = make_frames(seed, first, count, wear, _state["encoder"])
    llr = ch.region_llrs(CELL, PAGE, wear, MODE)[ch.region_index(planes, MODE)]
    decoded, stopped, iterations = _state["float"].decode(llr, LIMIT)
    success = stopped & (decoded == words).all(axis=1)
    raw_errors = (planes[0] != words).sum(axis=1)
    return first, success, iterations, raw_errors


def _fixed_batch(task):
    seed, first, count, wear, table, offset = task[:6]
    arithmetic = minsum_fixed.VARIANTS[task[6]] if len(task) > 6 else minsum_fixed.SPEC
    words, planes = make_frames(seed, first, count, wear, _state["encoder"])
    llr = np.asarray(table)[ch.region_index(planes, MODE)]
    decoded, success, iterations = _state["fixed"].decode(llr, offset, LIMIT, True, arithmetic)
    unsatisfied = np.nonzero(success & ~_state["code"].is_codeword(decoded))[0]
    if len(unsatisfied):
        raise RuntimeError("%s: frame %d succeeded with a nonzero syndrome" % (arithmetic.name, first + unsatisfied[0]))
    word_ok = (decoded == words).all(axis=1)
    return first, success, iterations, word_ok


def run_batches(pool, function, tasks):
    results = sorted(pool.map(function, tasks, chunksize=1), key=lambda item: item[0])
    return [np.concatenate(parts) for parts in list(zip(*results))[1:]]


def batches(seed, count, *extra):
    return [(seed, first, min(BATCH, count - first)) + extra for first in range(0, count, BATCH)]


# TABLES

def tables_for(wear, scale, companded=False):
    # (page types, modes) of quantized tables, TLC top page copies upper
    rows = []
    for page in range(4):
        source = min(page, CELL.pages - 1)
        llrs = [ch.region_llrs(CELL, source, wear, mode) for mode in range(3)]
        if companded:
            rows.append([ch.compand_llrs(values, scale, minsum_fixed.SPEC.entry) for values in llrs])
        else:
            rows.append([ch.quantize_llrs(values, scale) for values in llrs])
    return rows


def table_word(entries):
    word = 0
    for i, value in enumerate(entries):
        word |= (int(value) & 0xF) << (4 * i)
    return word


def write_tables(path, wear, scale):
    with open(path, "w") as handle:
        handle.write("// generated by dv/fer/study.py --tables (%s, wear %.2f, companded at %.3f APP LSBs per LLR unit)\n"
                     % (CELL.name, wear, scale))
        for page_tables in tables_for(wear, scale, companded=True):
            for entries in page_tables:
                handle.write("%08x\n" % table_word(entries))


def write_miscorrection_cases(path):
    # Each frame is checked to end on the complement under the old limit and on the word sent
    # under the specification's arithmetic before it is written.
    code = lc.Code()
    encoder = encode.Encoder(code)
    decoder = minsum_fixed.LayeredMinSum(code)
    table = np.array(tables_for(OPERATING_WEAR, APP_SCALE, companded=True)[PAGE][MODE])
    with open(path, "w") as handle:
        handle.write("// generated by dv/fer/study.py --cases (%s middle page, 3-bit, wear %.2f, matrix %s)\n"
                     % (CELL.name, OPERATING_WEAR, code.digest))
        handle.write("// per frame the H, S1 and S2 planes and the word sent, 144 lines each\n")
        for seed, frame in MISCORRECTION_FRAMES:
            words, planes = make_frames(seed, frame, 1, OPERATING_WEAR, encoder)
            llr = table[ch.region_index(planes, MODE)]
            old, old_success, _ = decoder.decode(llr, OFFSET, LIMIT, True, minsum_fixed.SELF_CORRECTED)
            new, new_success, iterations = decoder.decode(llr, OFFSET, LIMIT, True)
            if not (old_success[0] and (old[0] ^ words[0]).all()):
                raise RuntimeError("seed %d frame %d no longer ends on the complement" % (seed, frame))
            if not (new_success[0] and (new[0] == words[0]).all()):
                raise RuntimeError("seed %d frame %d does not decode" % (seed, frame))
            handle.write("// seed %d frame %d, decodes in %d iterations\n" % (seed, frame, iterations[0]))
            lc.write_blocks(handle, np.concatenate([planes[:, 0], words]))


# STEPS

def sweep(pool, frames):
    print("wear  raw BER  (model)    float fails  mean iterations")
    for wear in SWEEP_WEARS:
        success, iterations, raw_errors = run_batches(pool, _float_batch, batches(STUDY_SEED, frames, wear))
        measured = raw_errors.sum() / (frames * lc.CODE_BITS)
        model = ch.raw_bit_error_rate(CELL, PAGE, wear)
        print("%.2f  %.5f (%.5f)    %4d / %d   %.2f" % (wear, measured, model, (~success).sum(), frames,
                                                       iterations.mean()))
        sys.stdout.flush()


def fixed_study(pool, frames, wear, scales, offsets):
    llrs = ch.region_llrs(CELL, PAGE, wear, MODE)
    print("exact soft3 LLRs at wear %.2f: %s" % (wear, np.round(llrs, 2).tolist()))
    success, iterations, _ = run_batches(pool, _float_batch, batches(STUDY_SEED, frames, wear))
    print("float fails %d / %d, mean iterations %.2f" % ((~success).sum(), frames, iterations.mean()))
    print("scale  table                        " + "  ".join("offset %d" % o for o in offsets))
    best = None
    for scale in scales:
        table = ch.quantize_llrs(llrs, scale)
        counts = []
        for offset in offsets:
            success, iterations, word_ok = run_batches(
                pool, _fixed_batch, batches(STUDY_SEED, frames, wear, table.tolist(), offset, "offset min-sum"))
            fails = int((~(success & word_ok)).sum())
            counts.append(fails)
            if best is None or fails < best[0]:
                best = (fails, scale, offset)
        print("%.3f  %-28s %s" % (scale, table.tolist(), "  ".join("%8d" % c for c in counts)))
        sys.stdout.flush()
    print("best: %d fails at scale %.3f, offset %d" % best)


def variant_study(pool, frames, wear):
    # Each variant on the study frames, which chose it, and on the RTL frames
    seeds = (STUDY_SEED, FRAME_SEED)
    float_fails = []
    for seed in seeds:
        success, _, _ = run_batches(pool, _float_batch, batches(seed, frames, wear))
        float_fails.append(int((~success).sum()))
    print("float fails: seed %d %d, seed %d %d" % (seeds[0], float_fails[0], seeds[1], float_fails[1]))
    print("%-20s %-12s %-16s %6s  %14s  %14s" % ("arithmetic", "table", "APP values", "offset",
                                                  "seed %d" % seeds[0], "seed %d" % seeds[1]))
    for name, magnitudes, offset in VARIANTS:
        table = list(magnitudes) + [-m for m in magnitudes]
        counts = []
        for seed, reference in zip(seeds, float_fails):
            success, _, word_ok = run_batches(
                pool, _fixed_batch, batches(seed, frames, wear, table, offset, name))
            fails = int((~(success & word_ok)).sum())
            counts.append("%4d (%5.2f)" % (fails, fails / reference if reference else float("inf")))
        entry = minsum_fixed.VARIANTS[name].entry
        print("%-20s %-12s %-16s %6d  %14s  %14s" % (name, " ".join(map(str, magnitudes)),
                                                     " ".join(str(entry[m]) for m in magnitudes), offset, *counts))
        sys.stdout.flush()


def settings_key(code):
    return {"matrix": code.digest, "cell": CELL.name, "page": PAGE, "mode": MODE, "limit": LIMIT,
            "frames": FRAMES, "seed": FRAME_SEED, "wear": OPERATING_WEAR}


def write_frames(pool):
    code = lc.Code()
    encoder = encode.Encoder(code)
    os.makedirs(BUILD_FER, exist_ok=True)

    with open(os.path.join(BUILD_FER, "frames_planes.hex"), "w") as planes_file, \
            open(os.path.join(BUILD_FER, "frames_code.hex"), "w") as code_file:
        for first in range(0, FRAMES, BATCH):
            count = min(BATCH, FRAMES - first)
            words, planes = make_frames(FRAME_SEED, first, count, OPERATING_WEAR, encoder)
            for i in range(count):
                lc.write_blocks(planes_file, planes[:, i])
            lc.write_blocks(code_file, words)

    key = settings_key(code)
    key_path = os.path.join(BUILD_FER, "frames_float.key")
    float_path = os.path.join(BUILD_FER, "frames_float.txt")
    cached = os.path.exists(key_path) and os.path.exists(float_path) and json.load(open(key_path)) == key
    if cached:
        print("float reference taken from build/fer/frames_float.txt")
    else:
        success, iterations, _ = run_batches(pool, _float_batch, batches(FRAME_SEED, FRAMES, OPERATING_WEAR))
        with open(float_path, "w") as handle:
            for n in range(FRAMES):
                handle.write("%d %d %d\n" % (n, success[n], iterations[n]))
        with open(key_path, "w") as handle:
            json.dump(key, handle)

    table = np.array(tables_for(OPERATING_WEAR, APP_SCALE, companded=True)[PAGE][MODE])
    success, iterations, word_ok = run_batches(
        pool, _fixed_batch, batches(FRAME_SEED, FRAMES, OPERATING_WEAR, table.tolist(), OFFSET))
    with open(os.path.join(BUILD_FER, "frames_fixed.txt"), "w") as handle:
        for n in range(FRAMES):
            handle.write("%d %d %d %d\n" % (n, success[n], iterations[n], word_ok[n]))

    with open(os.path.join(BUILD_FER, "frames_settings.txt"), "w") as handle:
        handle.write("page_type %d\nread_mode %d\noffset %d\nlimit %d\nearly_term 1\nframes %d\n"
                     % (PAGE, MODE, OFFSET, LIMIT, FRAMES))

    float_fails = sum(1 for line in open(float_path) if line.split()[1] == "0")
    fixed_fails = int((~(success & word_ok)).sum())
    print("frames %d at wear %.2f: float fails %d, fixed fails %d (offset %d, table %s)"
          % (FRAMES, OPERATING_WEAR, float_fails, fixed_fails, OFFSET, table.tolist()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sweep", action="store_true", help="float FER against wear")
    parser.add_argument("--fixed", action="store_true", help="offset and scale study at the operating point")
    parser.add_argument("--tables", action="store_true", help="write the LLR table image")
    parser.add_argument("--frames", action="store_true", help="write the RTL frame files and both references")
    parser.add_argument("--variants", action="store_true", help="arithmetic variants at the operating point")
    parser.add_argument("--cases", action="store_true", help="write the miscorrection frames of the decoder test")
    parser.add_argument("--count", type=int, default=FRAMES)
    parser.add_argument("--wear", type=float, default=OPERATING_WEAR)
    parser.add_argument("--scales", type=float, nargs="+", default=STUDY_SCALES)
    parser.add_argument("--offsets", type=int, nargs="+", default=STUDY_OFFSETS)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    if args.tables:
        write_tables(LLR_TABLES, OPERATING_WEAR, APP_SCALE)
        print("wrote %s" % os.path.relpath(LLR_TABLES, lc.REPO_ROOT))
    if args.cases:
        write_miscorrection_cases(MISCORRECTION_CASES)
        print("wrote %s" % os.path.relpath(MISCORRECTION_CASES, lc.REPO_ROOT))
    if not (args.sweep or args.fixed or args.frames or args.variants):
        return

    # Build the encoder cache once before the workers load it
    encode.Encoder(lc.Code())
    started = time.time()
    with multiprocessing.get_context("fork").Pool(args.jobs, initializer=_worker_init) as pool:
        if args.sweep:
            sweep(pool, args.count)
        if args.fixed:
            fixed_study(pool, args.count, args.wear, args.scales, args.offsets)
        if args.variants:
            variant_study(pool, args.count, args.wear)
        if args.frames:
            write_frames(pool)
    print("elapsed %.0f s" % (time.time() - started))


if __name__ == "__main__":
    main()
