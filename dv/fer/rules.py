#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import re
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "code"))
sys.path.insert(0, HERE)
import channel as ch  # noqa: E402
import encode  # noqa: E402
import layered  # noqa: E402
import ldpc_code as lc  # noqa: E402
import study  # noqa: E402
from layered import Rule  # noqa: E402

BATCH = 50
CACHE = os.path.join(study.BUILD_FER, "cache")

# Companding of the second attempt
COMPANDED = (0, 1, 2, 3, 5, 7, 10, 14)

# FLOATING-POINT VARIANTS
def float_rules():
    box = (0.45, 0.3, 0.2, 0.1)  # near ln(1 + exp(-d)) at d = 0, 0.5, 1, 1.5
    return [
        Rule("normalized 0.8125", offset=0.0, scale=0.8125),
        Rule("normalized 0.875, offset 0.25", offset=0.25, scale=0.875),
        Rule("offset 0.35, spread 0.45 0.3 0.2 0.1 / 0.5", offset=0.35, spread=box, spread_step=0.5),
        Rule("offset 0.5, self-corrected, no flag", offset=0.5, erase="sign"),
        Rule("offset 0.5, self-corrected, flag", offset=0.5, erase="flag"),
        Rule("offset 0.5, self-corrected, record", offset=0.5, erase="record"),
        Rule("offset 0.65, self-corrected, record", offset=0.65, erase="record"),
        Rule("offset 0.5, spread 0.3 0.15 / 0.5, self-corrected, record", offset=0.5, spread=(0.3, 0.15),
             spread_step=0.5, erase="record"),
        Rule("normalized 0.875, offset 0.25, self-corrected, record", offset=0.25, scale=0.875, erase="record"),
    ]


def fixed_rules():
    # (rule, 3-bit table magnitudes for H = 0)
    base = dict(fixed=True, entry=COMPANDED, floor=1, offset=1)
    return [
        (Rule("companded, floor 1, self-corrected", erase="record", **base), (6, 4, 3, 1)),
        (Rule("companded, floor 1, self-corrected, 5-bit magnitude", erase="record", mag_max=31, **base),
         (6, 4, 3, 1)),
        (Rule("companded, floor 1, self-corrected, flag", erase="flag", **base), (6, 4, 3, 1)),
        (Rule("companded, floor 1, normalized 7/8, self-corrected", erase="record", factor=((-1, 3),), **base),
         (6, 4, 3, 1)),
        (Rule("companded, floor 1, self-corrected", erase="record", **base), (6, 5, 3, 1)),
        (Rule("companded, floor 1, self-corrected", erase="record", **base), (7, 4, 3, 1)),
    ]


def cached_frames(seed, count):
    path = os.path.join(CACHE, "frames_%d_%d.npz" % (seed, count))
    if os.path.exists(path):
        data = np.load(path)
        return data["words"], data["index"]
    code = lc.Code()
    encoder = encode.Encoder(code)
    words = np.zeros((count, lc.CODE_BITS), dtype=np.uint8)
    index = np.zeros((count, lc.CODE_BITS), dtype=np.uint8)
    for first in range(0, count, study.BATCH):
        n = min(study.BATCH, count - first)
        w, planes = study.make_frames(seed, first, n, study.OPERATING_WEAR, encoder)
        words[first:first + n] = w
        index[first:first + n] = ch.region_index(planes, study.MODE)
    os.makedirs(CACHE, exist_ok=True)
    np.savez(path, words=words, index=index)
    return words, index


_state = {}


def _init(seed, count):
    _state["code"] = lc.Code()
    _state["decoder"] = layered.Layered(_state["code"])
    _state["words"], _state["index"] = cached_frames(seed, count)


def _batch(task):
    first, count, rule, table = task
    words = _state["words"][first:first + count]
    llr = np.asarray(table)[_state["index"][first:first + count]]
    decoded, success, iterations, window = _state["decoder"].decode(llr, rule, study.LIMIT, True)
    word_ok = (decoded == words).all(axis=1)
    return first, success, iterations, word_ok, window


def run_rule(pool, rule, table, count):
    tasks = [(first, min(BATCH, count - first), rule, table) for first in range(0, count, BATCH)]
    parts = sorted(pool.map(_batch, tasks, chunksize=1), key=lambda item: item[0])
    success, iterations, word_ok, window = [np.concatenate(p) for p in list(zip(*parts))[1:]]
    return success, iterations, word_ok, window


def report(rule, table_text, result, seed):
    success, iterations, word_ok, window = result
    os.makedirs(CACHE, exist_ok=True)
    np.savez(os.path.join(CACHE, "result_%d_%s.npz" % (seed, "".join(c if c.isalnum() else "_" for c in rule.name
                                                                    + table_text))),
             success=success, iterations=iterations, word_ok=word_ok, window=window)
    fails = int((~(success & word_ok)).sum())
    late = int((word_ok & ~window).sum())  # right word, window not full at the end
    print("%-60s %-22s fails %4d (%4d with the limit check)  mean iterations %5.2f"
          % (rule.name, table_text, fails, fails - late, iterations.mean()))
    sys.stdout.flush()
    return fails


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=study.STUDY_SEED)
    parser.add_argument("--count", type=int, default=study.FRAMES)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--float", action="store_true", help="floating-point rules on exact LLRs")
    parser.add_argument("--fixed", action="store_true", help="fixed-point rules on 4-bit channel LLRs")
    parser.add_argument("--only", default="", help="run the rules whose name matches this expression")
    args = parser.parse_args()

    cached_frames(args.seed, args.count)
    started = time.time()
    exact = ch.region_llrs(study.CELL, study.PAGE, study.OPERATING_WEAR, study.MODE).tolist()
    with multiprocessing.get_context("fork").Pool(args.jobs, initializer=_init,
                                                  initargs=(args.seed, args.count)) as pool:
        if args.float:
            for rule in float_rules():
                if not re.search(args.only, rule.name):
                    continue
                report(rule, "exact", run_rule(pool, rule, exact, args.count), args.seed)
        if args.fixed:
            for rule, magnitudes in fixed_rules():
                if not re.search(args.only, rule.name):
                    continue
                table = list(magnitudes) + [-m for m in magnitudes]
                text = "table " + " ".join(map(str, magnitudes))
                report(rule, text, run_rule(pool, rule, table, args.count), args.seed)
    print("elapsed %.0f s" % (time.time() - started))


if __name__ == "__main__":
    main()
