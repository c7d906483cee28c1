import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "code"))
import ldpc_code as lc  # noqa: E402

WINDOW = lc.NUM_LAYERS


# CHECK-NODE RULES

@dataclass(frozen=True)
class Rule:
    # Layered min-sum variant. Values are LLR units in floating point and APP LSBs in fixed point.
    name: str
    offset: float = 0.5
    factor: tuple = ()  # fixed point: (sign, shift) terms added to m, e.g. ((-1, 2),) is 3/4
    scale: float = 1.0  # floating point factor
    spread: tuple = ()  # extra offset of the edges other than idx, indexed by min2 - min1
    spread_step: float = 1.0  # floating point width of one spread index
    floor: int = 0  # fixed point: a nonzero magnitude never drops below min(m, floor)
    erase: str = "none"  # self-correction: none, sign, record or flag
    limit_syndrome: bool = False  # at the limit, accept final hard decisions with a zero syndrome
    fixed: bool = False
    entry: tuple = tuple(range(8))  # fixed point APP magnitude of each channel magnitude
    app_max: int = 31
    mag_max: int = 15
    q_max: int = 31

    def scaled(self, m):
        if not self.fixed:
            return self.scale * m
        out = m.copy()
        for sign, shift in self.factor:
            out = out + sign * (m >> shift)
        return out

    def magnitudes(self, min1, min2):
        # message magnitude of the idx edge and of the others
        base_idx = self.scaled(min2) - self.offset
        base_other = self.scaled(min1) - self.offset
        if self.spread:
            table = np.asarray(self.spread, dtype=min1.dtype if self.fixed else float)
            diff = min2 - min1
            index = diff if self.fixed else np.floor(diff / self.spread_step).astype(np.int64)
            base_other = base_other - table[np.minimum(index, len(table) - 1)]
        zero = 0
        if self.fixed:
            mag_idx = np.maximum(base_idx, np.minimum(min2, self.floor))
            mag_other = np.maximum(base_other, np.minimum(min1, self.floor))
            return np.maximum(mag_idx, zero), np.maximum(mag_other, zero)
        return np.maximum(base_idx, zero), np.maximum(base_other, zero)


class Layered:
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

    def syndrome_zero(self, hard):
        zero = np.ones(len(hard), dtype=bool)
        for columns, _, lane_index, _ in self.layers:
            rows = np.bitwise_xor.reduce(hard[:, columns[:, None], lane_index], axis=1)
            zero &= ~rows.any(axis=1)
        return zero

    def decode(self, channel, rule, limit=20, early_termination=True):
        # channel: (frames, CODE_BITS) LLRs, integers in [-7, 7] for fixed point.
        # Returns hard words, success, iterations, and per frame whether the window was full at the end.
        frames = len(channel)
        if rule.fixed:
            entry = np.asarray(rule.entry, dtype=np.int16)
            channel = np.asarray(channel, dtype=np.int16)
            channel = np.where(channel < 0, -entry[np.abs(channel)], entry[np.abs(channel)])
            dtype = np.int16
        else:
            dtype = np.float32
        channel = channel.astype(dtype).reshape(frames, lc.NUM_COLS, lc.Z)
        app = np.zeros_like(channel)
        big = rule.mag_max if rule.fixed else np.float32(1e9)
        min1 = np.zeros((frames, lc.NUM_LAYERS, lc.Z), dtype=dtype)
        min2 = np.zeros_like(min1)
        index = np.zeros((frames, lc.NUM_LAYERS, lc.Z), dtype=np.int16)
        total = np.zeros((frames, lc.NUM_LAYERS, lc.Z), dtype=bool)
        signs = np.zeros((frames, self.code.num_edges, lc.Z), dtype=bool)
        erased = np.zeros_like(signs) if rule.erase == "flag" else None

        words = np.zeros((frames, lc.NUM_COLS, lc.Z), dtype=np.uint8)
        success = np.zeros(frames, dtype=bool)
        window = np.zeros(frames, dtype=bool)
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

            a = app[:, columns[:, None], lane_index]
            if iteration == 0:
                a[:, first] = channel[:, columns[first][:, None], lane_index[first]]
                q = a.copy()
            else:
                mag_idx, mag_other = rule.magnitudes(min1[:, k], min2[:, k])
                is_idx = positions == index[:, k][:, None, :]
                magnitude = np.where(is_idx, mag_idx[:, None, :], mag_other[:, None, :])
                r_old = np.where(signs[:, edges], -magnitude, magnitude)
                q = a - r_old
            if rule.fixed:
                q = np.clip(q, -rule.q_max, rule.q_max)
            q_sign = q < 0

            # Self-correction: a message whose sign changed since the last iteration enters as zero
            used = q
            if rule.erase != "none" and iteration > 0:
                previous = total[:, k][:, None, :] ^ signs[:, edges]
                flip = q_sign != previous
                if rule.erase == "flag":
                    flip &= ~erased[:, edges]
                if rule.erase == "record":
                    # the old message was nonzero for certain: min1 > 0 at idx, min2 > 0 elsewhere
                    was_idx = positions == index[:, k][:, None, :]
                    nonzero = np.where(was_idx, min1[:, k][:, None, :] > 0, min2[:, k][:, None, :] > 0)
                    flip &= nonzero
                used = np.where(flip, 0, q).astype(dtype)
                if rule.erase == "flag":
                    erased[:, edges] = flip
            q_magnitude = np.abs(used)
            if rule.fixed:
                q_magnitude = np.minimum(q_magnitude, rule.mag_max)

            new_index = np.argmin(q_magnitude, axis=1)
            new_min1 = np.take_along_axis(q_magnitude, new_index[:, None, :], axis=1)[:, 0]
            others = np.where(positions == new_index[:, None, :], big, q_magnitude)
            new_min2 = others.min(axis=1)
            new_total = np.bitwise_xor.reduce(q_sign, axis=1)

            mag_idx, mag_other = rule.magnitudes(new_min1, new_min2)
            is_idx = positions == new_index[:, None, :]
            magnitude = np.where(is_idx, mag_idx[:, None, :], mag_other[:, None, :])
            r_sign = new_total[:, None, :] ^ q_sign
            updated = q + np.where(r_sign, -magnitude, magnitude)
            if rule.fixed:
                updated = np.clip(updated, -rule.app_max, rule.app_max)
            updated = updated.astype(dtype)
            app[:, columns[:, None], lane_index] = updated
            signs[:, edges] = r_sign
            min1[:, k] = new_min1
            min2[:, k] = new_min2
            index[:, k] = new_index
            total[:, k] = new_total

            a_hard = a < 0
            parity_zero = ~np.bitwise_xor.reduce(a_hard, axis=1).any(axis=1)
            no_flip = ~((updated < 0) != a_hard).reshape(len(a), -1).any(axis=1)
            run = np.where(parity_zero & no_flip, run + 1, 0)

            finished = run >= WINDOW if early_termination else np.zeros(len(run), dtype=bool)
            if t == last_pass:
                finished = np.ones(len(run), dtype=bool)
            if finished.any():
                done = active[finished]
                hard = (app[finished] < 0).astype(np.uint8)
                words[done] = hard
                full = run[finished] >= WINDOW
                window[done] = full
                ok = full
                if rule.limit_syndrome and t == last_pass:
                    ok = full | self.syndrome_zero(hard)
                success[done] = ok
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
                if erased is not None:
                    erased = erased[keep]
                run = run[keep]

        return words.reshape(frames, lc.CODE_BITS), success, iterations, window
