import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "code"))
import ldpc_code as lc  # noqa: E402

APP_MAX = 31
WINDOW = lc.NUM_LAYERS


def sat6(values):
    return np.clip(values, -APP_MAX, APP_MAX)


# ARITHMETIC VARIANTS

@dataclass(frozen=True)
class Arithmetic:
    name: str
    entry: tuple = tuple(range(8))  # APP magnitude of each channel LLR magnitude
    floor: int = 0  # the offset never takes a nonzero magnitude below this
    erase: bool = False  # self-correction with the sign product kept in the record
    magnitude_max: int = 15  # check-node magnitude saturation

    def channel_to_app(self, channel):
        entry = np.asarray(self.entry, dtype=np.int16)
        channel = np.asarray(channel, dtype=np.int16)
        magnitude = np.minimum(np.abs(channel), len(entry) - 1)  # -8 enters as -7
        return np.where(channel < 0, -entry[magnitude], entry[magnitude])

    def magnitude(self, m, offset):
        return np.maximum(m - offset, np.minimum(m, self.floor))


PLAIN = Arithmetic("offset min-sum")
FLOOR = Arithmetic("floor 1", floor=1)
SHIFT = Arithmetic("shift", entry=tuple(2 * e for e in range(8)))
SHIFT_FLOOR = Arithmetic("shift, floor 1", entry=SHIFT.entry, floor=1)
COMPANDED = Arithmetic("companded", entry=(0, 1, 2, 3, 5, 7, 10, 14))
COMPANDED_FLOOR = Arithmetic("companded, floor 1", entry=COMPANDED.entry, floor=1)
SELF_CORRECTED = Arithmetic("companded, floor 1, self-corrected", entry=COMPANDED.entry, floor=1, erase=True)
MAGNITUDE_7 = Arithmetic("companded, floor 1, self-corrected, magnitude 7", entry=COMPANDED.entry, floor=1,
                         erase=True, magnitude_max=7)
SPEC = MAGNITUDE_7
VARIANTS = {a.name: a for a in (PLAIN, FLOOR, SHIFT, SHIFT_FLOOR, COMPANDED, COMPANDED_FLOOR, SELF_CORRECTED,
                                MAGNITUDE_7)}


class LayeredMinSum:
    def __init__(self, code):
        self.code = code
        lanes = np.arange(lc.Z)
        self.layers = []
        seen = set()
        for k, (columns, shifts) in enumerate(code.layers):
            edges = np.arange(code.layer_start[k], code.layer_start[k + 1])
            lane_index = (lanes[None, :] + shifts[:, None]) % lc.Z
            first = np.array([int(c) not in seen for c in columns])
            seen.update(int(c) for c in columns)
            self.layers.append((columns, edges, lane_index, first))

    def decode(self, channel, offset, limit=20, early_termination=True, arithmetic=SPEC):
        # channel: (frames, CODE_BITS) integer LLRs in [-7, 7], zero where masked.
        # Returns hard words, success flags and iterations reported.
        frames = len(channel)
        channel = arithmetic.channel_to_app(channel).reshape(frames, lc.NUM_COLS, lc.Z)
        app = np.zeros_like(channel)
        min1 = np.zeros((frames, lc.NUM_LAYERS, lc.Z), dtype=np.int16)
        min2 = np.zeros_like(min1)
        index = np.zeros_like(min1)
        total = np.zeros((frames, lc.NUM_LAYERS, lc.Z), dtype=bool)
        signs = np.zeros((frames, self.code.num_edges, lc.Z), dtype=bool)

        words = np.zeros((frames, lc.NUM_COLS, lc.Z), dtype=np.uint8)
        success = np.zeros(frames, dtype=bool)
        iterations = np.zeros(frames, dtype=np.int64)
        run = np.zeros(frames, dtype=np.int64)
        active = np.arange(frames)

        last_pass = lc.NUM_LAYERS * limit - 1
        for t in range(last_pass + 1):
            k = t % lc.NUM_LAYERS
            iteration = t // lc.NUM_LAYERS
            columns, edges, lane_index, first = self.layers[k]
            degree = len(columns)
            positions = np.arange(degree)[None, :, None]

            # Inputs and old messages
            a = app[:, columns[:, None], lane_index]
            if iteration == 0:
                a[:, first] = channel[:, columns[first][:, None], lane_index[first]]
                r_old = np.zeros_like(a)
            else:
                chosen = np.where(positions == index[:, k][:, None, :], min2[:, k][:, None, :], min1[:, k][:, None, :])
                magnitude = arithmetic.magnitude(chosen, offset)
                r_old = np.where(signs[:, edges], -magnitude, magnitude)

            # Check node
            q = sat6(a - r_old)
            q_magnitude = np.minimum(np.abs(q), arithmetic.magnitude_max)
            q_sign = q < 0
            if arithmetic.erase and iteration > 0:
                # a Q whose sign changed since the last iteration enters as zero, when the old
                # message was not zero
                old_hd = total[:, k][:, None, :] ^ signs[:, edges]
                was_idx = positions == index[:, k][:, None, :]
                nonzero = np.where(was_idx, min1[:, k][:, None, :] > 0, min2[:, k][:, None, :] > 0)
                q_magnitude = np.where(nonzero & (q_sign != old_hd), 0, q_magnitude)
            new_index = np.argmin(q_magnitude, axis=1)
            new_min1 = np.take_along_axis(q_magnitude, new_index[:, None, :], axis=1)[:, 0]
            others = np.where(positions == new_index[:, None, :], arithmetic.magnitude_max, q_magnitude)
            new_min2 = others.min(axis=1)
            total_sign = np.bitwise_xor.reduce(q_sign, axis=1)

            # Write back
            chosen = np.where(positions == new_index[:, None, :], new_min2[:, None, :], new_min1[:, None, :])
            magnitude = arithmetic.magnitude(chosen, offset)
            r_sign = total_sign[:, None, :] ^ q_sign
            updated = sat6(q + np.where(r_sign, -magnitude, magnitude))
            app[:, columns[:, None], lane_index] = updated
            signs[:, edges] = r_sign
            min1[:, k] = new_min1
            min2[:, k] = new_min2
            index[:, k] = new_index
            total[:, k] = total_sign

            # Termination window
            a_hard = a < 0
            parity_zero = ~np.bitwise_xor.reduce(a_hard, axis=1).any(axis=1)
            no_flip = ~((updated < 0) != a_hard).reshape(len(a), -1).any(axis=1)
            run = np.where(parity_zero & no_flip, run + 1, 0)

            finished = run >= WINDOW if early_termination else np.zeros(len(run), dtype=bool)
            if t == last_pass:
                finished = np.ones(len(run), dtype=bool)
            if finished.any():
                done = active[finished]
                words[done] = (app[finished] < 0).astype(np.uint8)
                success[done] = run[finished] >= WINDOW
                iterations[done] = iteration + 1
                keep = ~finished
                active = active[keep]
                if len(active) == 0:
                    break
                channel = channel[keep]
                app = app[keep]
                min1 = min1[keep]
                min2 = min2[keep]
                index = index[keep]
                total = total[keep]
                signs = signs[keep]
                run = run[keep]

        return words.reshape(frames, lc.CODE_BITS), success, iterations


# SCALAR REFERENCE

def decode_scalar(code, channel, offset, limit=20, early_termination=True, arithmetic=SPEC):
    # One frame, one row at a time, for checking the vectorized decoder
    def entry(x):
        return -arithmetic.entry[min(-x, 7)] if x < 0 else arithmetic.entry[min(x, 7)]

    def offset_magnitude(m):
        return max(m - offset, min(m, arithmetic.floor))

    channel = [entry(int(x)) for x in channel]
    app = [0] * lc.CODE_BITS
    touched = set()
    records = {}
    signs = {}
    run = 0
    last_pass = lc.NUM_LAYERS * limit - 1
    for t in range(last_pass + 1):
        k = t % lc.NUM_LAYERS
        iteration = t // lc.NUM_LAYERS
        columns, shifts = code.layers[k]
        first_edge = int(code.layer_start[k])
        parity_zero = True
        flipped = False
        for r in range(lc.Z):
            bits = [int(c) * lc.Z + (r + int(s)) % lc.Z for c, s in zip(columns, shifts)]
            inputs = []
            for p, bit in enumerate(bits):
                if iteration == 0 and int(columns[p]) not in touched:
                    inputs.append(channel[bit])
                else:
                    inputs.append(app[bit])
            q = []
            erased = [False] * len(inputs)
            for p, a in enumerate(inputs):
                r_old = 0
                if iteration > 0:
                    low, second, position, product = records[k, r]
                    m = second if p == position else low
                    magnitude = offset_magnitude(m)
                    r_old = -magnitude if signs[first_edge + p, r] else magnitude
                q.append(max(-APP_MAX, min(APP_MAX, a - r_old)))
                if arithmetic.erase and iteration > 0:
                    old_hd = product ^ signs[first_edge + p, r]
                    nonzero = low > 0 if p == position else second > 0
                    erased[p] = nonzero and (q[p] < 0) != old_hd
            low, second, position = arithmetic.magnitude_max, arithmetic.magnitude_max, 0
            for p, value in enumerate(q):
                magnitude = 0 if erased[p] else min(abs(value), arithmetic.magnitude_max)
                if magnitude < low:
                    second, low, position = low, magnitude, p
                elif magnitude < second:
                    second = magnitude
            total = 0
            for value in q:
                total ^= int(value < 0)
            row_parity = 0
            for p, bit in enumerate(bits):
                m = second if p == position else low
                magnitude = offset_magnitude(m)
                sign = total ^ int(q[p] < 0)
                new = max(-APP_MAX, min(APP_MAX, q[p] + (-magnitude if sign else magnitude)))
                app[bit] = new
                signs[first_edge + p, r] = sign
                row_parity ^= int(inputs[p] < 0)
                if (new < 0) != (inputs[p] < 0):
                    flipped = True
            if row_parity:
                parity_zero = False
            records[k, r] = (low, second, position, total)
        touched.update(int(c) for c in columns)
        run = run + 1 if parity_zero and not flipped else 0
        if (early_termination and run >= WINDOW) or t == last_pass:
            break
    word = np.array([int(v < 0) for v in app], dtype=np.uint8)
    return word, run >= WINDOW, t // lc.NUM_LAYERS + 1


def self_test(frames=3, seed=11):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import channel as ch
    import encode

    code = lc.Code()
    rng = np.random.default_rng(seed)
    words = encode.Encoder(code).encode(encode.random_info(rng, frames))
    decoder = LayeredMinSum(code)
    failures = 0
    cases = [(3.3, 1, 20, True, SPEC), (3.55, 1, 3, True, SPEC), (3.3, 2, 2, False, SPEC), (3.0, 1, 5, False, SPEC),
             (3.0, 0, 20, True, SPEC), (3.3, 1, 20, True, SHIFT), (3.55, 3, 4, True, COMPANDED),
             (3.5, 1, 6, True, COMPANDED_FLOOR), (3.0, 2, 3, False, Arithmetic("floor 2", floor=2)),
             (3.3, 1, 5, True, SELF_CORRECTED),
             (3.55, 1, 5, True, PLAIN), (3.6, 0, 4, True, SPEC)]
    for wear, offset, limit, early, arithmetic in cases:
        planes = ch.transmit(ch.TLC, 1, words, wear, rng)
        table = ch.quantize_llrs(ch.region_llrs(ch.TLC, 1, wear, ch.READ_SOFT3), 0.75)
        llr = table[ch.region_index(planes, ch.READ_SOFT3)]
        llr[:, rng.integers(0, lc.CODE_BITS, size=40)] = 0
        fast = decoder.decode(llr, offset, limit, early, arithmetic)
        for n in range(frames):
            word, success, iterations = decode_scalar(code, llr[n], offset, limit, early, arithmetic)
            same = (word == fast[0][n]).all() and success == fast[1][n] and iterations == fast[2][n]
            failures += not same
            print("%s, wear %.2f offset %d limit %d early %d frame %d: success %d iterations %d %s"
                  % (arithmetic.name, wear, offset, limit, early, n, success, iterations,
                     "match" if same else "MISMATCH"))
    return failures


if __name__ == "__main__":
    sys.exit(1 if self_test() else 0)
