#!/usr/bin/env python3
import argparse
import pathlib

import numpy as np

NUM_SLICES = 4
NUM_OUT = 16
PT_MAX = 15


class Build:
    def __init__(self, num_barrel, num_endcap):
        self.nb = num_barrel
        self.ne = num_endcap
        self.ncand = 2 * num_barrel + 4 * num_endcap
        self.idx_w = next(w for w, lim in ((9, 256), (8, 128), (7, 64), (6, 32), (5, 0))
                          if self.ncand > lim)
        self.rec_w = 17 + self.idx_w
        self.kps = self.ncand // NUM_SLICES
        # Slice k holds barrel links [k*NB/4, (k+1)*NB/4), two slots each,
        # then endcap links [k*NE/4, (k+1)*NE/4), four slots each.
        self.slice_index = np.zeros((NUM_SLICES, self.kps), dtype=np.int64)
        nbs = num_barrel // NUM_SLICES
        nes = num_endcap // NUM_SLICES
        for k in range(NUM_SLICES):
            pos = 0
            for link in range(k * nbs, (k + 1) * nbs):
                for slot in range(2):
                    self.slice_index[k, pos] = 2 * link + slot
                    pos += 1
            for link in range(k * nes, (k + 1) * nes):
                for slot in range(4):
                    self.slice_index[k, pos] = 2 * num_barrel + 4 * link + slot
                    pos += 1
            assert pos == self.kps

    def records(self, pt, flags, roi, not_iso, index):
        """Pack {pt, ~index, not_iso, flags, roi}; pt == 0 gives the all-zero record."""
        idx_n = (~index) & ((1 << self.idx_w) - 1)
        rec = ((pt << (13 + self.idx_w)) | (idx_n << 13) | (not_iso << 12) | (flags << 8) | roi)
        return np.where(pt > 0, rec, 0)


def expected(build, pt, flags, roi, not_iso):
    """Top NUM_OUT records of one crossing, arrays indexed by candidate index."""
    index = np.arange(build.ncand)
    valid = pt > 0
    order = np.lexsort((index[valid], -pt[valid]))
    chosen = index[valid][order][:NUM_OUT]
    out = np.zeros(NUM_OUT, dtype=np.int64)
    out[:len(chosen)] = build.records(pt[chosen], flags[chosen], roi[chosen], not_iso[chosen],
                                      chosen)
    return out


def directed(build, rng):
    """Named candidate sets, pT/flags/roi arrays indexed by candidate index, and
    not_iso or None for random marks."""
    n = build.ncand
    sets = []

    def add(name, pt, flags=None, roi=None, not_iso=None):
        flags = rng.integers(0, 16, n) if flags is None else flags
        roi = rng.integers(0, 256, n) if roi is None else roi
        sets.append((name, np.asarray(pt, dtype=np.int64), flags, roi, not_iso))

    zeros = np.zeros(n, dtype=np.int64)
    add("all_empty", zeros)
    for idx in (0, n - 1, n // 2, int(build.slice_index[3, -1]), int(build.slice_index[0, 0])):
        pt = zeros.copy()
        pt[idx] = int(rng.integers(1, PT_MAX + 1))
        add(f"single_{idx}", pt)
    add("all_valid_random", rng.integers(1, PT_MAX + 1, n))
    add("all_max_pt", np.full(n, PT_MAX))
    add("all_equal_pt", np.full(n, 7))
    add("all_min_pt", np.full(n, 1))
    add("ties_two_values", rng.choice([9, 10], n))
    add("ties_sparse", np.where(rng.random(n) < 0.2, rng.choice([3, 12], n), 0))
    add("all_empty_after_full", zeros)
    add("flags_roi_ones", np.full(n, PT_MAX), np.full(n, 15), np.full(n, 255), np.ones(n, np.int64))
    add("flags_roi_zero", rng.integers(1, PT_MAX + 1, n), np.zeros(n, np.int64),
        np.zeros(n, np.int64), np.zeros(n, np.int64))
    for count in (15, 16, 17):
        pt = zeros.copy()
        pt[rng.choice(n, count, replace=False)] = rng.integers(1, PT_MAX + 1, count)
        add(f"exactly_{count}_valid", pt)
    pt = zeros.copy()
    pt[build.slice_index[3]] = rng.integers(1, PT_MAX + 1, build.kps)
    add("slice3_only", pt)
    pt = zeros.copy()
    pt[build.slice_index[0]] = PT_MAX
    add("slice0_only_max", pt)
    add("pt_rising_with_index", np.minimum(1 + np.arange(n) * PT_MAX // n, PT_MAX))
    add("pt_falling_with_index", np.maximum(PT_MAX - np.arange(n) * PT_MAX // n, 1))
    pt = np.full(n, 5)
    pt[-NUM_OUT:] = PT_MAX
    add("max_at_highest_index", pt)
    pt = np.full(n, 5)
    pt[build.slice_index[:, -1]] = 6
    add("winners_last_in_slices", pt)
    add("all_valid_random_2", rng.integers(1, PT_MAX + 1, n))
    add("all_empty_end", zeros)
    return sets


def random_set(build, rng, number):
    n = build.ncand
    density = (0.02, 0.1, 0.3, 0.6, 1.0)[number % 5]
    if number % 3 == 0:
        pt = rng.choice([4, 8, 15], n)  # many ties
    else:
        pt = rng.integers(1, PT_MAX + 1, n)
    pt = np.where(rng.random(n) < density, pt, 0)
    return (f"random_{number}", pt, rng.integers(0, 16, n), rng.integers(0, 256, n), None)


def main():
    parser = argparse.ArgumentParser(
        description="Write stim.hex, exp.hex and names.txt for the sorter testbench.")
    parser.add_argument("--barrel", type=int, required=True)
    parser.add_argument("--endcap", type=int, required=True)
    parser.add_argument("--crossings", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    build = Build(args.barrel, args.endcap)
    rng = np.random.default_rng(args.seed)
    # The isolation marks have a generator of their own, so that the other
    # fields keep the values they had before the record carried the mark.
    iso_rng = np.random.default_rng([args.seed, 1])
    sets = directed(build, rng)
    if len(sets) > args.crossings:
        parser.error(f"need at least {len(sets)} crossings for the directed sets")
    number = 0
    while len(sets) < args.crossings:
        sets.append(random_set(build, rng, number))
        number += 1

    digits = (build.rec_w + 3) // 4
    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "stim.hex", "w") as stim, open(args.out / "exp.hex", "w") as exp, \
            open(args.out / "names.txt", "w") as names:
        for number, (name, pt, flags, roi, not_iso) in enumerate(sets):
            if not_iso is None:
                not_iso = iso_rng.integers(0, 2, build.ncand)
            index = np.arange(build.ncand)
            rec = build.records(pt, flags, roi, not_iso, index)
            # Half of the random crossings shuffle the records inside each slice.
            shuffle = name.startswith("random") and number % 2 == 1
            for k in range(NUM_SLICES):
                order = build.slice_index[k]
                if shuffle:
                    order = rng.permutation(order)
                stim.writelines(f"{int(r):0{digits}x}\n" for r in rec[order])
            exp.writelines(f"{int(r):0{digits}x}\n"
                           for r in expected(build, pt, flags, roi, not_iso))
            names.write(f"{name}\n")


if __name__ == "__main__":
    main()
