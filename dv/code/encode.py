#!/usr/bin/env python3
import argparse
import os
import sys
import time
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ldpc_code as lc  # noqa: E402

# The information block ends in the CRC-32 of the user bytes at every circulant size, so a
# reduced code carries INFO_BITS / 8 - 4 user bytes.
CRC_BYTES = 4


def user_bytes():
    return lc.INFO_BITS // 8 - CRC_BYTES


class Encoder:
    def __init__(self, code=None):
        self.code = code or lc.Code()
        self.inverse = self.load_inverse()

    def load_inverse(self):
        path = lc.cache_path(self.code, "parity_inverse.npy")
        if os.path.exists(path):
            packed = np.load(path)
        else:
            started = time.time()
            dense = lc.parity_part(self.code)
            fixed = lc.FIXED_PARITY_BIT - lc.INFO_BITS
            reduced = np.delete(np.delete(dense, lc.DROPPED_ROW, axis=0), fixed, axis=1)
            packed = lc.gf2_inverse(lc.pack_rows(reduced), reduced.shape[0])
            if packed is None:
                raise RuntimeError("parity part without the fixed bit and dropped row is singular")
            np.save(path, packed)
            print("parity inverse built in %.1f s, cached in %s" % (time.time() - started, os.path.relpath(path, lc.REPO_ROOT)))
        size = lc.PARITY_COLS * lc.Z - 1
        return lc.unpack_rows(packed, size).astype(np.float32)

    def encode(self, info_bits, batch=256):
        info_bits = np.asarray(info_bits, dtype=np.uint8)
        words = np.zeros((len(info_bits), lc.CODE_BITS), dtype=np.uint8)
        words[:, :lc.INFO_BITS] = info_bits
        fixed = lc.FIXED_PARITY_BIT - lc.INFO_BITS
        for start in range(0, len(info_bits), batch):
            chunk = info_bits[start:start + batch]
            syndrome = np.delete(lc.info_syndrome(self.code, chunk), lc.DROPPED_ROW, axis=1)
            solved = (self.inverse @ syndrome.T.astype(np.float32)).T
            parity = np.insert(solved.astype(np.int64) & 1, fixed, 0, axis=1)
            words[start:start + batch, lc.INFO_BITS:] = parity
        if not self.code.is_codeword(words).all():
            raise RuntimeError("encoder produced a word with a nonzero syndrome")
        return words


# USER DATA

def info_block(user):
    # user bytes (4,092 at Z = 256) and their CRC-32, stored little-endian
    crc = zlib.crc32(user.tobytes()) & 0xFFFFFFFF
    return np.concatenate([user, np.frombuffer(crc.to_bytes(4, "little"), dtype=np.uint8)])


def bytes_to_bits(data):
    return np.unpackbits(np.asarray(data, dtype=np.uint8), bitorder="little")


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")


def crc_ok(word):
    block = bits_to_bytes(word[:lc.INFO_BITS])
    user = user_bytes()
    return zlib.crc32(block[:user].tobytes()) & 0xFFFFFFFF == int.from_bytes(block[user:].tobytes(), "little")


def random_info(rng, count):
    info = np.zeros((count, lc.INFO_BITS), dtype=np.uint8)
    for n in range(count):
        user = rng.integers(0, 256, size=user_bytes(), dtype=np.uint8)
        info[n] = bytes_to_bits(info_block(user))
    return info


def codeword_pool(seed, count, encoder=None):
    encoder = encoder or Encoder()
    rng = np.random.default_rng(seed)
    return encoder.encode(random_info(rng, count))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--all-ones", action="store_true", help="append the all-ones word")
    parser.add_argument("--size", type=int, default=lc.Z, help="circulant size, a power of two")
    parser.add_argument("--matrix", help="matrix image, by default the one of the size in dv/tests/cases")
    args = parser.parse_args()
    lc.set_circulant(args.size)

    encoder = Encoder(lc.Code(args.matrix))
    words = codeword_pool(args.seed, args.count, encoder)
    if args.all_ones:
        ones = np.ones((1, lc.CODE_BITS), dtype=np.uint8)
        if not encoder.code.is_codeword(ones).all():
            raise RuntimeError("all-ones word is not a codeword of this matrix")
        words = np.concatenate([words, ones])
    for word in words[:args.count]:
        assert crc_ok(word)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        lc.write_blocks(handle, words)

    check = lc.read_blocks(args.out)
    assert (check == words).all()
    print("wrote %d codewords to %s" % (len(words), args.out))


if __name__ == "__main__":
    main()
