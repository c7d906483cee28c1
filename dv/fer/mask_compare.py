#!/usr/bin/env python3
import argparse
import glob
import os
import sys

TARGET_SHARE = 0.5  # masked failures allowed per unmasked failure


class ResultError(Exception):
    pass


def read_run(directory, mode, frames):
    # one line per frame: frame, success, iterations, mask applied, and the unsatisfied checks of
    # the block's word at its last successful decode (-1 when no decode succeeded)
    rows = {}
    paths = sorted(glob.glob(os.path.join(directory, "%s_*.txt" % mode)))
    if not paths:
        raise ResultError("no %s results in %s" % (mode, directory))
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                if len(fields) != 5:
                    raise ResultError("%s line %d: expected 5 fields" % (path, number))
                frame, success, iterations, masked, unsatisfied = (int(x) for x in fields)
                if frame in rows:
                    raise ResultError("%s: frame %d given twice" % (path, frame))
                if success and unsatisfied != 0:
                    raise ResultError("%s: frame %d completed OK with %d unsatisfied checks"
                                      % (path, frame, unsatisfied))
                rows[frame] = (success, iterations, masked)
    missing = [frame for frame in range(frames) if frame not in rows]
    if missing:
        raise ResultError("%s run lacks %d frames, the first %d" % (mode, len(missing), missing[0]))
    return rows


def main():
    parser = argparse.ArgumentParser(description="mask-assisted against unmasked frame failures")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--frames", type=int, default=1000)
    args = parser.parse_args()
    try:
        plain = read_run(args.dir, "plain", args.frames)
        masked = read_run(args.dir, "mask", args.frames)
    except (OSError, ValueError, ResultError) as error:
        print("mask-fer: %s" % error, file=sys.stderr)
        return 1

    frames = range(args.frames)
    plain_fails = sum(1 for n in frames if not plain[n][0])
    masked_fails = sum(1 for n in frames if not masked[n][0])
    rescued = sum(1 for n in frames if not plain[n][0] and masked[n][0])
    lost = sum(1 for n in frames if plain[n][0] and not masked[n][0])
    unmasked_decodes = sum(1 for n in frames if masked[n][0] and not masked[n][2])
    print("frames %d" % args.frames)
    print("unmasked failures %d" % plain_fails)
    print("mask-assisted failures %d" % masked_fails)
    print("rescued by the mask %d, lost with the mask %d" % (rescued, lost))
    if unmasked_decodes:
        print("mask-assisted frames decoded without a mask: %d" % unmasked_decodes)
        return 1
    limit = TARGET_SHARE * plain_fails
    if masked_fails > limit:
        print("target missed: %d failures, at most %.1f allowed" % (masked_fails, limit))
        return 1
    print("target met: %d failures, at most %.1f allowed" % (masked_fails, limit))
    return 0


if __name__ == "__main__":
    sys.exit(main())
