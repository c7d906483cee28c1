#!/usr/bin/env python3
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPO_ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
TARGET_RATIO = 1.5


class ResultError(Exception):
    pass


def read_settings(path):
    settings = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                settings[fields[0]] = int(fields[1])
    return settings


def read_results(path, frames, columns):
    # frame number first, one line per frame, every frame exactly once
    if not os.path.exists(path):
        raise ResultError("%s is missing" % path)
    rows = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != columns:
                raise ResultError("%s line %d: expected %d fields" % (path, number, columns))
            values = [int(x) for x in fields]
            if values[0] in rows:
                raise ResultError("%s: frame %d given twice" % (path, values[0]))
            rows[values[0]] = values[1:]
    missing = [n for n in range(frames) if n not in rows]
    if missing:
        raise ResultError("%s: %d of %d frames missing, first %d" % (path, len(missing), frames, missing[0]))
    extra = sorted(set(rows) - set(range(frames)))
    if extra:
        raise ResultError("%s: unexpected frame %d" % (path, extra[0]))
    return [rows[n] for n in range(frames)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default=os.path.join(REPO_ROOT, "build", "fer"))
    parser.add_argument("--rtl", default=None, help="RTL results, default rtl_results.txt in --dir")
    parser.add_argument("--exact", action="store_true",
                        help="also fail when a frame differs from the fixed-point model")
    args = parser.parse_args()
    rtl_path = args.rtl or os.path.join(args.dir, "rtl_results.txt")

    try:
        frames = read_settings(os.path.join(args.dir, "frames_settings.txt"))["frames"]
        reference = read_results(os.path.join(args.dir, "frames_float.txt"), frames, 3)
        rtl = read_results(rtl_path, frames, 5)
        fixed_path = os.path.join(args.dir, "frames_fixed.txt")
        fixed = read_results(fixed_path, frames, 4) if os.path.exists(fixed_path) else None
    except (OSError, KeyError, ValueError, ResultError) as error:
        print("FAIL: %s" % error)
        return 2

    float_fails = sum(1 for success, _ in reference if not success)
    rtl_fails = sum(1 for success, _, word_ok, _ in rtl if not (success and word_ok))
    ratio = rtl_fails / float_fails if float_fails else float("inf") if rtl_fails else 0.0
    passed = rtl_fails <= TARGET_RATIO * float_fails

    # Success must leave a codeword, whatever the termination rule decided
    unsatisfied = [n for n in range(frames) if rtl[n][0] and rtl[n][3] != 0]
    wrong_words = [n for n in range(frames) if rtl[n][0] and not rtl[n][2]]

    print("frames               %d" % frames)
    print("float BP failures    %d" % float_fails)
    print("RTL failures         %d" % rtl_fails)
    print("ratio                %.3f (limit %.1f)" % (ratio, TARGET_RATIO))
    print("successes on another codeword %d" % len(wrong_words))
    print("successes with a nonzero syndrome %d" % len(unsatisfied))
    for n in unsatisfied[:10]:
        print("  frame %d: %d unsatisfied checks" % (n, rtl[n][3]))
    if unsatisfied:
        passed = False

    # Per-frame agreement with the bit-exact model
    if fixed is not None:
        fixed_fails = sum(1 for success, _, word_ok in fixed if not (success and word_ok))
        differing = [n for n in range(frames) if rtl[n][:3] != fixed[n]]
        print("fixed-point failures %d" % fixed_fails)
        print("frames differing from the fixed-point model: %d" % len(differing))
        for n in differing[:10]:
            print("  frame %d: RTL %s, model %s" % (n, rtl[n][:3], fixed[n]))
        if args.exact and differing:
            passed = False
    elif args.exact:
        print("fixed-point results missing")
        passed = False

    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
