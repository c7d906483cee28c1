import math
from dataclasses import dataclass

import numpy as np

READ_HARD = 0
READ_SOFT2 = 1
READ_SOFT3 = 2
MODE_ENTRIES = (2, 4, 8)

LLR_LIMIT = 40.0


@dataclass(frozen=True)
class CellType:
    name: str
    levels: int
    spacing: float  # volts between programmed level means
    sigma: float  # programmed level sigma at wear 1, volts
    erased_gap: float = 1.5  # erased to first programmed mean, in spacings
    erased_width: float = 1.5  # erased sigma over programmed sigma

    @property
    def pages(self):
        return int(math.log2(self.levels))

    @property
    def delta(self):
        return self.spacing / 8

    def means(self):
        means = self.spacing * np.arange(self.levels, dtype=float)
        means[0] = self.spacing * (1 - self.erased_gap)
        return means

    def sigmas(self, wear):
        sigmas = np.full(self.levels, self.sigma * wear)
        sigmas[0] *= self.erased_width
        return sigmas

    def thresholds(self):
        means = self.means()
        return (means[:-1] + means[1:]) / 2

    def level_bits(self):
        # (levels, pages) stored bits. Page 0 (lower) takes the most significant
        # bit of the reflected Gray code, and the erased level stores all ones.
        gray = np.arange(self.levels) ^ (np.arange(self.levels) >> 1)
        shifts = np.arange(self.pages - 1, -1, -1)
        return (1 - ((gray[:, None] >> shifts[None, :]) & 1)).astype(np.uint8)

    def page_thresholds(self, page):
        bits = self.level_bits()[:, page]
        return self.thresholds()[np.nonzero(bits[1:] != bits[:-1])[0]]


TLC = CellType("tlc", levels=8, spacing=0.6, sigma=0.05)
QLC = CellType("qlc", levels=16, spacing=0.3, sigma=0.05)


# WRITE

def program_levels(cell, page, bits, rng):
    # The other pages of the word line carry random bits, so the level is
    # uniform over the levels whose bit on this page matches the data.
    bits = np.asarray(bits, dtype=np.uint8)
    stored = cell.level_bits()[:, page]
    choices = [np.nonzero(stored == value)[0] for value in (0, 1)]
    pick = rng.integers(0, cell.levels // 2, size=bits.shape)
    return np.where(bits == 0, choices[0][pick], choices[1][pick])


def sample_vt(cell, levels, wear, rng, stuck=None):
    # stuck: (positions, pinned levels) along the last axis of levels
    levels = np.array(levels)
    if stuck is not None:
        positions, pinned = stuck
        levels[..., positions] = pinned
    means = cell.means()[levels]
    sigmas = cell.sigmas(wear)[levels]
    return means + sigmas * rng.standard_normal(levels.shape)


# READ

def read_planes(cell, page, vt):
    # H from the hard level, S1 and S2 from the distance to the nearest of
    # the page's own thresholds
    hard_level = np.searchsorted(cell.thresholds(), vt, side="right")
    hard = cell.level_bits()[hard_level, page]
    distance = np.min(np.abs(vt[..., None] - cell.page_thresholds(page)), axis=-1)
    delta = cell.delta
    soft1 = distance < 2 * delta
    soft2 = (distance < delta) | ((distance >= 2 * delta) & (distance < 3 * delta))
    return hard.astype(np.uint8), soft1.astype(np.uint8), soft2.astype(np.uint8)


def region_index(planes, mode):
    hard, soft1, soft2 = planes
    if mode == READ_HARD:
        return hard.astype(np.int64)
    if mode == READ_SOFT2:
        return 2 * hard.astype(np.int64) + soft1
    return 4 * hard.astype(np.int64) + 2 * soft1 + soft2


# REGION PROBABILITIES

def _interval_probability(low, high, mean, sigma):
    # P(low <= X < high) for a Gaussian, from the tail nearer the interval
    a = (low - mean) / (sigma * math.sqrt(2))
    b = (high - mean) / (sigma * math.sqrt(2))
    if a >= 0:
        return 0.5 * (math.erfc(a) - math.erfc(b))
    if b <= 0:
        return 0.5 * (math.erfc(-b) - math.erfc(-a))
    return 1 - 0.5 * (math.erfc(-a) + math.erfc(b))


def region_probabilities(cell, page, wear, mode):
    # (entries, 2): P(region | stored bit 0 or 1) with equiprobable levels
    delta = cell.delta
    points = np.concatenate([cell.page_thresholds(page) + k * delta for k in range(-3, 4)])
    points = np.concatenate([cell.thresholds(), points])
    edges = np.concatenate([[-np.inf], np.unique(points), [np.inf]])
    finite = edges[1:-1]
    probes = np.concatenate([[finite[0] - 1], (finite[:-1] + finite[1:]) / 2, [finite[-1] + 1]])
    regions = region_index(read_planes(cell, page, probes), mode)

    means = cell.means()
    sigmas = cell.sigmas(wear)
    stored = cell.level_bits()[:, page]
    result = np.zeros((MODE_ENTRIES[mode], 2))
    for interval, region in enumerate(regions):
        for level in range(cell.levels):
            p = _interval_probability(edges[interval], edges[interval + 1], means[level], sigmas[level])
            result[region, stored[level]] += p / (cell.levels // 2)
    return result


def region_llrs(cell, page, wear, mode):
    # log(P(region | 0) / P(region | 1)), limited to +-LLR_LIMIT
    probabilities = region_probabilities(cell, page, wear, mode)
    with np.errstate(divide="ignore"):
        llrs = np.log(probabilities[:, 0]) - np.log(probabilities[:, 1])
    return np.clip(np.nan_to_num(llrs, nan=0.0), -LLR_LIMIT, LLR_LIMIT)


def raw_bit_error_rate(cell, page, wear):
    probabilities = region_probabilities(cell, page, wear, READ_HARD)
    # region index is H, so errors are H = 1 for bit 0 and H = 0 for bit 1
    return 0.5 * (probabilities[1, 0] + probabilities[0, 1])


def quantize_llrs(llrs, scale, limit=7):
    # round to nearest, ties away from zero
    scaled = np.asarray(llrs) * scale
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -limit, limit).astype(np.int64)


def compand_llrs(llrs, scale, entry):
    # the channel value whose APP entry lies nearest to the scaled LLR, the smaller one on a tie
    scaled = np.abs(np.asarray(llrs)) * scale
    entry = np.asarray(entry, dtype=float)
    codes = np.argmin(np.abs(scaled[..., None] - entry[None, :]), axis=-1)
    return (np.where(np.asarray(llrs) < 0, -codes, codes)).astype(np.int64)


# FRAMES

def transmit(cell, page, codewords, wear, rng, stuck=None):
    levels = program_levels(cell, page, codewords, rng)
    vt = sample_vt(cell, levels, wear, rng, stuck)
    return read_planes(cell, page, vt)
