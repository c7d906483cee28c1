import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "code"))
import ldpc_code as lc  # noqa: E402

MESSAGE_LIMIT = 30.0
PHI_FLOOR = 1e-12


def phi(x):
    # -log(tanh(x / 2)), which is its own inverse
    x = np.clip(x, PHI_FLOOR, MESSAGE_LIMIT)
    return -np.log(np.tanh(x / 2))


class FloodingDecoder:
    def __init__(self, code):
        self.code = code
        lanes = np.arange(lc.Z)
        shifts = code.edge_shift[:, None]
        self.to_check = (lanes[None, :] + shifts) % lc.Z  # check row r reads lane (r + s) mod Z
        self.to_bit = (lanes[None, :] - shifts) % lc.Z
        self.columns = code.edge_column
        self.layer_start = code.layer_start[:-1]
        self.column_order = np.argsort(self.columns, kind="stable")
        self.column_start = np.searchsorted(self.columns[self.column_order], np.arange(lc.NUM_COLS))

    def gather(self, planes):
        # (frames, columns, Z) bit order to (frames, edges, Z) check order
        return planes[:, self.columns[:, None], self.to_check]

    def to_bit_order(self, messages):
        return np.take_along_axis(messages, self.to_bit[None, :, :], axis=2)

    def syndrome_ok(self, hard):
        checks = np.bitwise_xor.reduceat(self.gather(hard), self.layer_start, axis=1)
        return ~checks.reshape(len(hard), -1).any(axis=1)

    def check_update(self, q):
        sign = q < 0
        magnitude = phi(np.abs(q))
        total = np.add.reduceat(magnitude, self.layer_start, axis=1)
        parity = np.bitwise_xor.reduceat(sign, self.layer_start, axis=1)
        layer_of_edge = self.code.edge_layer
        extrinsic = phi(total[:, layer_of_edge] - magnitude)
        negative = parity[:, layer_of_edge] ^ sign
        return np.where(negative, -extrinsic, extrinsic)

    def decode(self, llr, max_iterations=20):
        # llr: (frames, CODE_BITS). Returns hard words, zero-syndrome flags
        # and iteration counts.
        frames = len(llr)
        channel = np.clip(np.asarray(llr, dtype=np.float64), -MESSAGE_LIMIT, MESSAGE_LIMIT)
        channel = channel.reshape(frames, lc.NUM_COLS, lc.Z)
        words = (channel < 0).astype(np.uint8)
        stopped = self.syndrome_ok(words)
        iterations = np.zeros(frames, dtype=np.int64)

        active = np.nonzero(~stopped)[0]
        q = self.gather(channel[active])
        for iteration in range(1, max_iterations + 1):
            if len(active) == 0:
                break
            r = self.check_update(q)
            bit_r = self.to_bit_order(r)
            sums = np.add.reduceat(bit_r[:, self.column_order], self.column_start, axis=1)
            app = channel[active] + sums
            hard = (app < 0).astype(np.uint8)
            words[active] = hard
            iterations[active] = iteration
            done = self.syndrome_ok(hard)
            stopped[active[done]] = True

            keep = ~done
            active = active[keep]
            q_bits = app[keep][:, self.columns, :] - bit_r[keep]
            q = np.take_along_axis(q_bits, self.to_check[None, :, :], axis=2)
            q = np.clip(q, -MESSAGE_LIMIT, MESSAGE_LIMIT)

        return words.reshape(frames, lc.CODE_BITS), stopped, iterations
