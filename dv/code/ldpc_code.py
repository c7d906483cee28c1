import hashlib
import os

import numpy as np

Z = 256
NUM_LAYERS = 16
NUM_COLS = 144
INFO_COLS = 128
PARITY_COLS = NUM_COLS - INFO_COLS
CODE_BITS = NUM_COLS * Z
INFO_BITS = INFO_COLS * Z
MIN_LAYER_EDGES = 8
MAX_LAYER_EDGES = 48
MAX_EDGES = 640

# The encoder fixes the last codeword bit to zero and drops the last check row
# of the last layer, because the parity part has rank 4095 and not 4096.
FIXED_PARITY_BIT = CODE_BITS - 1
DROPPED_ROW = NUM_LAYERS * Z - 1

REPO_ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
BUILD_CODE = os.path.join(REPO_ROOT, "build", "code")


def matrix_image(size):
    name = "code_matrix.hex" if size == 256 else "code_matrix_z%d.hex" % size
    return os.path.join(REPO_ROOT, "dv", "tests", "cases", name)


MATRIX_IMAGE = matrix_image(Z)


# CIRCULANT SIZE
# Builds for layout and formal use a smaller circulant with the same base matrix size. Every
# size-dependent name of this module is set here, so callers read them as attributes after the
# call.

def set_circulant(size):
    global Z, CODE_BITS, INFO_BITS, FIXED_PARITY_BIT, DROPPED_ROW, MATRIX_IMAGE
    if size < 8 or size > 256 or size & (size - 1):
        raise ValueError("circulant size %d is not a power of two from 8 to 256" % size)
    Z = size
    CODE_BITS = NUM_COLS * Z
    INFO_BITS = INFO_COLS * Z
    FIXED_PARITY_BIT = CODE_BITS - 1
    DROPPED_ROW = NUM_LAYERS * Z - 1
    MATRIX_IMAGE = matrix_image(Z)


# MATRIX IMAGE

def pack_entry(last, shift, column):
    return (int(last) << 16) | (int(shift) << 8) | int(column)


def read_image(path=None):
    entries = []
    path = path or MATRIX_IMAGE
    with open(path) as handle:
        for line in handle:
            text = line.split("//")[0].strip()
            if text:
                entries.append(int(text, 16))
    return entries


def write_image(path, layers, comment):
    with open(path, "w") as handle:
        handle.write("// " + comment + "\n")
        for columns, shifts in layers:
            for position, (column, shift) in enumerate(zip(columns, shifts)):
                last = position == len(columns) - 1
                handle.write("%05x\n" % pack_entry(last, shift, column))


def split_layers(entries):
    layers = []
    columns = []
    shifts = []
    for entry in entries:
        columns.append(entry & 0xFF)
        shifts.append((entry >> 8) & 0xFF)
        if entry >> 16 & 1:
            layers.append((np.array(columns), np.array(shifts)))
            columns = []
            shifts = []
    if columns:
        raise ValueError("matrix image ends inside a layer")
    return layers


class Code:
    def __init__(self, path=None):
        path = path or MATRIX_IMAGE
        self.path = path
        with open(path, "rb") as handle:
            self.digest = hashlib.sha1(handle.read()).hexdigest()[:16]
        self.layers = split_layers(read_image(path))
        self.check_limits()

        # Edge tables in schedule order
        self.edge_layer = np.concatenate([np.full(len(c), k) for k, (c, _) in enumerate(self.layers)])
        self.edge_column = np.concatenate([c for c, _ in self.layers])
        self.edge_shift = np.concatenate([s for _, s in self.layers])
        self.num_edges = len(self.edge_column)
        lanes = np.arange(Z)
        self.edge_bits = self.edge_column[:, None] * Z + (lanes[None, :] + self.edge_shift[:, None]) % Z
        self.layer_start = np.cumsum([0] + [len(c) for c, _ in self.layers])

    def check_limits(self):
        if len(self.layers) != NUM_LAYERS:
            raise ValueError("expected %d layers, found %d" % (NUM_LAYERS, len(self.layers)))
        used = np.zeros(NUM_COLS, dtype=int)
        for k, (columns, _) in enumerate(self.layers):
            if not MIN_LAYER_EDGES <= len(columns) <= MAX_LAYER_EDGES:
                raise ValueError("layer %d has %d edges" % (k, len(columns)))
            if len(set(columns.tolist())) != len(columns):
                raise ValueError("layer %d holds a column twice" % k)
            if columns.max() >= NUM_COLS:
                raise ValueError("layer %d names column %d" % (k, columns.max()))
            used[columns] += 1
        if used.min() == 0:
            raise ValueError("column %d is never used" % int(np.argmin(used)))
        if sum(len(c) for c, _ in self.layers) > MAX_EDGES:
            raise ValueError("too many edges")

    def base_shifts(self):
        # -1 marks an empty circulant
        base = np.full((NUM_LAYERS, NUM_COLS), -1, dtype=int)
        for k, (columns, shifts) in enumerate(self.layers):
            base[k, columns] = shifts
        return base

    def syndrome(self, words):
        # words: (frames, CODE_BITS) of 0/1, result (frames, layers, Z)
        words = np.asarray(words, dtype=np.uint8)
        result = np.zeros((words.shape[0], NUM_LAYERS, Z), dtype=np.uint8)
        for e in range(self.num_edges):
            result[:, self.edge_layer[e], :] ^= words[:, self.edge_bits[e]]
        return result

    def is_codeword(self, words):
        return ~self.syndrome(words).reshape(len(words), -1).any(axis=1)

    def check_rows(self):
        # (row number, bit positions) of every check row
        rows = []
        for k, (columns, shifts) in enumerate(self.layers):
            for r in range(Z):
                rows.append(columns * Z + (r + shifts) % Z)
        return rows


# GF(2) ON PACKED ROWS

def pack_rows(dense):
    dense = np.asarray(dense, dtype=np.uint8)
    width = (dense.shape[1] + 63) // 64 * 64
    padded = np.zeros((dense.shape[0], width), dtype=np.uint8)
    padded[:, :dense.shape[1]] = dense
    return np.packbits(padded, axis=1, bitorder="little").view(np.uint64).copy()


def unpack_rows(packed, width):
    bits = np.unpackbits(packed.view(np.uint8), axis=1, bitorder="little")
    return bits[:, :width]


def gf2_rank(packed, width):
    rows = packed.copy()
    rank = 0
    for column in range(width):
        word = column >> 6
        bit = np.uint64(1) << np.uint64(column & 63)
        hits = np.nonzero(rows[rank:, word] & bit)[0]
        if len(hits) == 0:
            continue
        pivot = rank + hits[0]
        if pivot != rank:
            rows[[rank, pivot]] = rows[[pivot, rank]]
        below = rank + 1 + np.nonzero(rows[rank + 1:, word] & bit)[0]
        rows[below, word:] ^= rows[rank, word:]
        rank += 1
        if rank == rows.shape[0]:
            break
    return rank


def gf2_inverse(packed, size):
    # Gauss-Jordan on [A | I], None when A is singular
    augmented = np.concatenate([packed, pack_rows(np.eye(size, dtype=np.uint8))], axis=1)
    words = packed.shape[1]
    for column in range(size):
        word = column >> 6
        bit = np.uint64(1) << np.uint64(column & 63)
        hits = np.nonzero(augmented[column:, word] & bit)[0]
        if len(hits) == 0:
            return None
        pivot = column + hits[0]
        if pivot != column:
            augmented[[column, pivot]] = augmented[[pivot, column]]
        others = np.nonzero(augmented[:, word] & bit)[0]
        others = others[others != column]
        augmented[others, word:] ^= augmented[column, word:]
    return augmented[:, words:]


# SPARSE PARTS OF H

def parity_part(code):
    # dense parity part of H, (4096, 4096) at Z = 256
    dense = np.zeros((NUM_LAYERS * Z, PARITY_COLS * Z), dtype=np.uint8)
    lanes = np.arange(Z)
    for k, (columns, shifts) in enumerate(code.layers):
        for column, shift in zip(columns, shifts):
            if column >= INFO_COLS:
                dense[k * Z + lanes, (column - INFO_COLS) * Z + (lanes + shift) % Z] = 1
    return dense


def info_syndrome(code, info_bits):
    # A*u for (frames, INFO_BITS) information words, result (frames, 16 Z)
    frames = info_bits.shape[0]
    result = np.zeros((frames, NUM_LAYERS, Z), dtype=np.uint8)
    for e in range(code.num_edges):
        if code.edge_column[e] < INFO_COLS:
            result[:, code.edge_layer[e], :] ^= info_bits[:, code.edge_bits[e]]
    return result.reshape(frames, NUM_LAYERS * Z)


# BLOCK HEX FILES

def words_to_lines(word):
    # one codeword or plane (CODE_BITS,) to 144 lines, lane Z - 1 first
    blocks = np.asarray(word, dtype=np.uint8).reshape(NUM_COLS, Z)[:, ::-1]
    packed = np.packbits(blocks, axis=1)
    return [row.tobytes().hex() for row in packed]


def write_blocks(handle, words):
    for word in words:
        handle.write("\n".join(words_to_lines(word)))
        handle.write("\n")


def read_blocks(path, lines_per_word=NUM_COLS):
    rows = []
    with open(path) as handle:
        for line in handle:
            text = line.split("//")[0].strip()
            if text:
                rows.append(bytes.fromhex(text.rjust(Z // 4, "0")))
    if len(rows) % lines_per_word:
        raise ValueError("%s holds %d lines, not a multiple of %d" % (path, len(rows), lines_per_word))
    raw = np.frombuffer(b"".join(rows), dtype=np.uint8).reshape(len(rows), Z // 8)
    bits = np.unpackbits(raw, axis=1)[:, ::-1]
    return bits.reshape(len(rows) // lines_per_word, lines_per_word * Z)


# PIPELINE MODEL

def pipeline_stalls(code_layers, pipe_latency=12, iterations=4):
    # Reads issue one edge a cycle. A read of a column waits until the last
    # pending write of that column is one cycle old. A layer's writes start
    # pipe_latency cycles after its last read, one a cycle, in edge order.
    written = {}
    write_free = 0
    cycle = 0
    stalls = []
    for _ in range(iterations):
        stall = 0
        for columns, _ in code_layers:
            for column in columns:
                ready = written.get(int(column), -1) + 1
                if ready > cycle:
                    stall += ready - cycle
                    cycle = ready
                cycle += 1
            last_read = cycle - 1
            write_start = max(last_read + pipe_latency, write_free)
            for position, column in enumerate(columns):
                written[int(column)] = write_start + position
            write_free = write_start + len(columns)
        stalls.append(stall)
    return stalls


def cache_path(code, name):
    os.makedirs(BUILD_CODE, exist_ok=True)
    return os.path.join(BUILD_CODE, "%s_%s" % (code.digest, name))
