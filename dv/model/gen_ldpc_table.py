#!/usr/bin/env python3
"""Design, check and print the QC-LDPC (17280, 14592) base matrix; write rtl/include/cw_ldpc_table.vh."""

import argparse
import os
import random
import re
import sys

import numpy as np

Z = 384
ROWS = 7
COLS = 45
INFO_COLS = 38
ROW_WEIGHT = 32
CIRCS = ROWS * ROW_WEIGHT
COL_W = 6
SHIFT_W = 9

SEED = 20261220
SHIFT_CANDIDATES = 3000
SHIFT_PASSES = 3
SCHED_MOVES = 400000

# Block column 38 has shifts EDGE, 0, EDGE in rows 0, 3, 6. The two EDGE circulants
# cancel when all rows are summed, so p0 is the sum of all row syndromes.
PAR0_ROWS = (0, 3, 6)
PAR0_SHIFT_EDGE = 1

# Information columns that miss two rows miss a pair three rows apart (cyclically),
# which keeps every run of consecutive rows short for the decoder schedule.
ONE_ZERO = [0, 1, 2, 3, 4, 5, 6, 0, 1, 2, 3, 4, 5, 6, 0, 1, 2, 3, 4]
TWO_ZERO = [(0, 3), (1, 4), (2, 5), (3, 6), (4, 0), (5, 1), (6, 2),
            (0, 3), (1, 4), (2, 5), (3, 6), (4, 0), (5, 1), (6, 2),
            (2, 5), (3, 6), (4, 0), (5, 1), (3, 6)]


class Rng:
    """Version-stable integers from random.random(), which Python keeps fixed per seed."""

    def __init__(self, seed):
        self.r = random.Random(seed)

    def below(self, n):
        return int(self.r.random() * n)

    def shuffle(self, items):
        for i in range(len(items) - 1, 0, -1):
            j = self.below(i + 1)
            items[i], items[j] = items[j], items[i]


def info_pattern():
    """Row membership of the information columns (7 x 38 booleans)."""
    rows = []
    for m in ONE_ZERO:
        rows.append([r != m for r in range(ROWS)])
    for a, b in TWO_ZERO:
        rows.append([r not in (a, b) for r in range(ROWS)])
    mask = np.array(rows, dtype=bool).T
    assert mask.shape == (ROWS, INFO_COLS)
    return mask


def parity_part(base):
    for r in PAR0_ROWS:
        base[r, INFO_COLS] = PAR0_SHIFT_EDGE if r != 3 else 0
    for j in range(1, ROWS):
        base[j - 1, INFO_COLS + j] = 0
        base[j, INFO_COLS + j] = 0


class CycleTables:
    """Histograms of shift differences per row pair, for 4- and 6-cycle counting."""

    def __init__(self):
        self.diff = np.zeros((ROWS, ROWS, Z), dtype=np.int64)

    def add(self, column, sign):
        rows = [r for r in range(ROWS) if column[r] >= 0]
        for a in rows:
            for b in rows:
                if a != b:
                    self.diff[a, b, (column[a] - column[b]) % Z] += sign

    def six_cycle_table(self):
        # u[r1, r2, v]: paths r2 -> r3 -> r1 through two other columns whose shift sum is v
        spectrum = np.fft.rfft(self.diff, axis=2)
        u = np.zeros((ROWS, ROWS, Z))
        for r1 in range(ROWS):
            for r2 in range(ROWS):
                if r1 == r2:
                    continue
                acc = np.zeros(Z // 2 + 1, dtype=complex)
                for r3 in range(ROWS):
                    if r3 not in (r1, r2):
                        acc += spectrum[r2, r3] * spectrum[r3, r1]
                u[r1, r2] = np.fft.irfft(acc, n=Z)
        return np.rint(u).astype(np.int64)

    def score(self, cands, rows, u):
        """4-cycle flag and 6-cycle count of each candidate column (cands: n x ROWS)."""
        bad = np.zeros(len(cands), dtype=bool)
        six = np.zeros(len(cands), dtype=np.int64)
        for a in rows:
            for b in rows:
                if a == b:
                    continue
                d = (cands[:, a] - cands[:, b]) % Z
                bad |= self.diff[a, b, d] > 0
                six += u[a, b, (-d) % Z]
        return bad, six // 2


def design_shifts(rng):
    base = -np.ones((ROWS, COLS), dtype=np.int64)
    parity_part(base)
    mask = info_pattern()
    tables = CycleTables()
    for c in range(INFO_COLS, COLS):
        tables.add(base[:, c], 1)

    order = list(range(INFO_COLS))
    for sweep in range(SHIFT_PASSES + 1):
        rng.shuffle(order)
        for c in order:
            if sweep > 0:
                tables.add(base[:, c], -1)
            rows = [r for r in range(ROWS) if mask[r, c]]
            cands = np.array([[rng.below(Z) for _ in range(ROWS)] for _ in range(SHIFT_CANDIDATES)],
                             dtype=np.int64)
            if sweep > 0:
                cands[0] = np.where(mask[:, c], base[:, c], 0)
            u = tables.six_cycle_table()
            bad, six = tables.score(cands, rows, u)
            six[bad] = np.iinfo(np.int64).max
            best = int(np.argmin(six))
            if bad[best]:
                raise RuntimeError(f"no 4-cycle-free shifts found for column {c}")
            base[:, c] = np.where(mask[:, c], cands[best], -1)
            tables.add(base[:, c], 1)
    return base


def schedule_gaps(pos, present):
    """Slot differences k_{r+1}(c) - k_r(c) of every column shared by consecutive layers."""
    nxt = np.roll(pos, -1, axis=0)
    shared = present & np.roll(present, -1, axis=0)
    return (nxt - pos)[shared]


def schedule_cost(pos, present):
    gaps = schedule_gaps(pos, present)
    low = gaps.min()
    return -1000 * int(low) + 10 * int((gaps == low).sum()) + int((gaps == low + 1).sum())


def run_phase(present):
    """Place of each circulant within its run of consecutive rows, 0 at the run's first row, 1 at its last."""
    phase = np.full(present.shape, 0.5)
    for c in range(COLS):
        for r in range(ROWS):
            if not present[r, c]:
                continue
            first = r
            while present[(first - 1) % ROWS, c] and (first - 1) % ROWS != r:
                first = (first - 1) % ROWS
            last = r
            while present[(last + 1) % ROWS, c] and (last + 1) % ROWS != r:
                last = (last + 1) % ROWS
            length = (last - first) % ROWS + 1
            if length > 1:
                phase[r, c] = ((r - first) % ROWS) / (length - 1)
    return phase


def design_schedule(base, rng):
    """Read order per row: start from the run phase, then anneal on the smallest slot gap."""
    present = base >= 0
    phase = run_phase(present)
    row_cols = [np.nonzero(present[r])[0] for r in range(ROWS)]
    pos = -np.ones((ROWS, COLS), dtype=np.int64)
    for r in range(ROWS):
        ranked = row_cols[r][np.argsort(phase[r, row_cols[r]], kind="stable")]
        pos[r, ranked] = np.arange(ROW_WEIGHT)

    cost = schedule_cost(pos, present)
    best, best_cost = pos.copy(), cost
    for move in range(SCHED_MOVES):
        temp = 20.0 * (1.0 - move / SCHED_MOVES) + 0.3
        r = rng.below(ROWS)
        a = row_cols[r][rng.below(ROW_WEIGHT)]
        b = row_cols[r][rng.below(ROW_WEIGHT)]
        if a == b:
            continue
        pos[r, a], pos[r, b] = pos[r, b], pos[r, a]
        new = schedule_cost(pos, present)
        if new <= cost or rng.r.random() < np.exp((cost - new) / temp):
            cost = new
            if cost < best_cost:
                best, best_cost = pos.copy(), cost
        else:
            pos[r, a], pos[r, b] = pos[r, b], pos[r, a]

    order = np.zeros((ROWS, ROW_WEIGHT), dtype=np.int64)
    for r in range(ROWS):
        order[r, best[r, row_cols[r]]] = row_cols[r]
    return order


def design():
    """Return (base, order): base[r, c] is the shift or -1, order[r, k] the k-th column read in row r."""
    rng = Rng(SEED)
    base = design_shifts(rng)
    order = design_schedule(base, rng)
    return base, order


def min_distance(order):
    """Smallest write-to-read distance in circulant slots, layer r to layer r+1 (cyclic)."""
    pos = -np.ones((ROWS, COLS), dtype=np.int64)
    for r in range(ROWS):
        pos[r, order[r]] = np.arange(ROW_WEIGHT)
    return ROW_WEIGHT + int(schedule_gaps(pos, pos >= 0).min())


def min_cycle_distance(order, parallel):
    """Smallest read-to-read distance in cycles at P circulants per cycle, two codewords alternating layers."""
    pos = -np.ones((ROWS, COLS), dtype=np.int64)
    for r in range(ROWS):
        pos[r, order[r]] = np.arange(ROW_WEIGHT)
    present = pos >= 0
    cycle = np.where(present, pos // parallel, 0)
    gaps = schedule_gaps(cycle, present)
    return 2 * ROW_WEIGHT // parallel + int(gaps.min())


def lifted_girth(base, limit=8):
    """Girth of the lifted Tanner graph by BFS from one bit of every block column, up to limit."""
    checks_of = []
    for c in range(COLS):
        for i in range(Z):
            checks_of.append([])
    bits_of = [[] for _ in range(ROWS * Z)]
    for r in range(ROWS):
        for c in range(COLS):
            s = base[r, c]
            if s < 0:
                continue
            for i in range(Z):
                n = c * Z + (i + s) % Z
                bits_of[r * Z + i].append(n)
                checks_of[n].append(r * Z + i)
    girth = None
    for c in range(COLS):
        root = ('v', c * Z)
        dist = {root: 0}
        parent = {root: None}
        frontier = [root]
        depth = 0
        found = None
        while frontier and depth * 2 < limit and found is None:
            nxt = []
            for node in frontier:
                kind, idx = node
                neigh = [('c', m) for m in checks_of[idx]] if kind == 'v' else [('v', m) for m in bits_of[idx]]
                for nb in neigh:
                    if nb == parent[node]:
                        continue
                    if nb in dist:
                        length = dist[node] + dist[nb] + 1
                        if found is None or length < found:
                            found = length
                    else:
                        dist[nb] = dist[node] + 1
                        parent[nb] = node
                        nxt.append(nb)
            frontier = nxt
            depth += 1
        if found is not None and (girth is None or found < girth):
            girth = found
    return girth


def count_six_cycles(base):
    count = 0
    for r1 in range(ROWS):
        for r2 in range(r1 + 1, ROWS):
            for r3 in range(r2 + 1, ROWS):
                for a in range(COLS):
                    for b in range(COLS):
                        for c in range(COLS):
                            if a == b or b == c or a == c:
                                continue
                            s = [base[r1, a], base[r2, a], base[r2, b], base[r3, b], base[r3, c], base[r1, c]]
                            if min(s) < 0:
                                continue
                            if (s[0] - s[1] + s[2] - s[3] + s[4] - s[5]) % Z == 0:
                                count += 1
    return count


def check(base, order):
    present = base >= 0
    assert (present.sum(axis=1) == ROW_WEIGHT).all(), "row weight"
    assert present.sum() == CIRCS
    col_deg = present.sum(axis=0)
    assert (col_deg[:INFO_COLS] >= 5).all() and (col_deg[:INFO_COLS] <= 6).all(), "info column degree"
    assert [r for r in range(ROWS) if present[r, INFO_COLS]] == list(PAR0_ROWS)
    s = [base[r, INFO_COLS] for r in PAR0_ROWS]
    assert s[0] == s[2] and s[1] == 0 and s[0] != 0, "column 38 shifts"
    for j in range(1, ROWS):
        col = INFO_COLS + j
        assert [r for r in range(ROWS) if present[r, col]] == [j - 1, j], "dual diagonal"
        assert base[j - 1, col] == 0 and base[j, col] == 0, "dual diagonal shift"
    for r1 in range(ROWS):
        for r2 in range(r1 + 1, ROWS):
            both = present[r1] & present[r2]
            d = (base[r1, both] - base[r2, both]) % Z
            assert len(set(d.tolist())) == len(d), f"4-cycle in rows {r1}, {r2}"
    for r in range(ROWS):
        assert sorted(order[r].tolist()) == sorted(np.nonzero(present[r])[0].tolist()), "schedule"


def packed(entries, width, group, label):
    """Verilog concatenation with entry 0 in the least significant bits, one group per line."""
    groups = [entries[i:i + group] for i in range(0, len(entries), group)]
    lines = []
    for g in reversed(range(len(groups))):
        items = ", ".join(f"{width}'d{int(v)}" for v in reversed(groups[g]))
        comma = "," if g > 0 else ""
        lines.append(f"    {items}{comma}  // {label} {g}")
    return "{\n" + "\n".join(lines) + "\n}"


def vh_text(base, order):
    present = base >= 0
    sched_col = order.reshape(-1)
    sched_shift = np.array([base[r, order[r, k]] for r in range(ROWS) for k in range(ROW_WEIGHT)])
    info_shift = [max(base[r, c], 0) for c in range(INFO_COLS) for r in range(ROWS)]
    info_mask = [int(present[r, c]) for c in range(INFO_COLS) for r in range(ROWS)]
    base_shift = [max(base[r, c], 0) for c in range(COLS) for r in range(ROWS)]
    base_mask = [int(present[r, c]) for c in range(COLS) for r in range(ROWS)]
    out = []
    out.append("// Generated by dv/model/gen_ldpc_table.py; do not edit.")
    out.append("")
    out.append("// Every includer uses only some of these tables.")
    out.append("/* verilator lint_off UNUSEDPARAM */")
    out.append("")
    out.append("// Code size")
    out.append(f"localparam integer LDPC_Z = {Z};")
    out.append(f"localparam integer LDPC_ROWS = {ROWS};")
    out.append(f"localparam integer LDPC_COLS = {COLS};")
    out.append(f"localparam integer LDPC_INFO_COLS = {INFO_COLS};")
    out.append(f"localparam integer LDPC_ROW_WEIGHT = {ROW_WEIGHT};")
    out.append(f"localparam integer LDPC_CIRCS = {CIRCS};")
    out.append(f"localparam integer LDPC_COL_W = {COL_W};")
    out.append(f"localparam integer LDPC_SHIFT_W = {SHIFT_W};")
    out.append("")
    out.append("// Parity column 38: shift EDGE in rows 0 and 6, shift 0 in row MID")
    out.append(f"localparam integer LDPC_PAR0_SHIFT_EDGE = {PAR0_SHIFT_EDGE};")
    out.append(f"localparam integer LDPC_PAR0_MID_ROW = {PAR0_ROWS[1]};")
    out.append("")
    out.append("// Decoder read order, entry r*32+k")
    out.append("localparam [LDPC_CIRCS*LDPC_COL_W-1:0] LDPC_SCHED_COL = "
               + packed(sched_col, COL_W, ROW_WEIGHT, "row") + ";")
    out.append("")
    out.append("localparam [LDPC_CIRCS*LDPC_SHIFT_W-1:0] LDPC_SCHED_SHIFT = "
               + packed(sched_shift, SHIFT_W, ROW_WEIGHT, "row") + ";")
    out.append("")
    out.append("// Information part by column, entry c*7+r")
    out.append("localparam [LDPC_INFO_COLS*LDPC_ROWS*LDPC_SHIFT_W-1:0] LDPC_INFO_SHIFT = "
               + packed(info_shift, SHIFT_W, ROWS, "column") + ";")
    out.append("")
    out.append("localparam [LDPC_INFO_COLS*LDPC_ROWS-1:0] LDPC_INFO_MASK = "
               + packed(info_mask, 1, ROWS, "column") + ";")
    out.append("")
    out.append("// Whole base matrix by column, entry c*7+r")
    out.append("localparam [LDPC_COLS*LDPC_ROWS*LDPC_SHIFT_W-1:0] LDPC_BASE_SHIFT = "
               + packed(base_shift, SHIFT_W, ROWS, "column") + ";")
    out.append("")
    out.append("localparam [LDPC_COLS*LDPC_ROWS-1:0] LDPC_BASE_MASK = "
               + packed(base_mask, 1, ROWS, "column") + ";")
    out.append("")
    out.append("/* verilator lint_on UNUSEDPARAM */")
    return "\n".join(out) + "\n"


# Decoder banks: DEC_P posterior banks, one per lane, and 48 / DEC_P column places
# per bank. Every row has exactly 32 / DEC_P circulants in each bank, so a lane
# reads one circulant of every cycle group from its own bank.
BANK_PARALLELS = (8, 4, 2)
BANK_PLACES = 48
BANK_NONE = 63


def bank_cover(present, parallel):
    """Partition the columns into banks with ROW_WEIGHT / parallel circulants per row in each."""
    per_row = ROW_WEIGHT // parallel
    kinds = {}
    for c in range(COLS):
        kinds.setdefault(tuple(int(x) for x in present[:, c]), []).append(c)
    keys = sorted(kinds, key=lambda k: (len(kinds[k]), sum(k), k))
    avail = np.array([len(kinds[k]) for k in keys])
    vectors = [np.array(k) for k in keys]
    candidates = []

    def enumerate_banks(i, counts, rows):
        if (rows == per_row).all():
            candidates.append(np.array(counts + [0] * (len(keys) - len(counts))))
            return
        if i == len(keys):
            return
        for m in range(avail[i] + 1):
            total = rows + m * vectors[i]
            if (total > per_row).any():
                break
            enumerate_banks(i + 1, counts + [m], total)

    enumerate_banks(0, [], np.zeros(ROWS, dtype=np.int64))
    chosen = []

    def cover(rest):
        if len(chosen) == parallel:
            return not rest.any()
        first = int(np.nonzero(rest)[0][0])
        for bank in candidates:
            if bank[first] and not (bank > rest).any() and bank.sum() <= BANK_PLACES // parallel:
                chosen.append(bank)
                if cover(rest - bank):
                    return True
                chosen.pop()
        return False

    if not cover(avail):
        raise RuntimeError(f"no bank partition at P = {parallel}")
    pools = {k: list(kinds[k]) for k in keys}
    banks = []
    for bank in chosen:
        cols = []
        for j, k in enumerate(keys):
            for _ in range(bank[j]):
                cols.append(pools[k].pop(0))
        banks.append(sorted(cols))
    return banks


def gap_allowed(gap, groups):
    """Group of a column in layer r+1 minus its group in layer r that the pipeline takes.

    A group's new posteriors are written 5 + groups cycles after its read, and the
    next layer of the same codeword reads 2 x groups cycles after. Reads that meet
    the write in the read stage take it from the write stage, reads one cycle
    earlier would need a value not made yet, and a read in the cycle of the write
    would get the old word, so both are refused."""
    return gap >= 4 - groups and gap != 5 - groups


def bank_groups(cols, present, parallel, budget=2000000):
    """Cycle group of each (row, column) of one bank, a permutation per row."""
    groups = ROW_WEIGHT // parallel
    rows_cols = [[c for c in cols if present[r, c]] for r in range(ROWS)]
    place = {}
    visits = [0]

    def fits(r, c, g):
        before = ((r - 1) % ROWS, c)
        after = ((r + 1) % ROWS, c)
        if before in place and not gap_allowed(g - place[before], groups):
            return False
        if after in place and not gap_allowed(place[after] - g, groups):
            return False
        return True

    cells = [(r, c) for r in range(ROWS) for c in rows_cols[r]]
    taken = [set() for _ in range(ROWS)]

    def search(i):
        visits[0] += 1
        if visits[0] > budget:
            return False
        if i == len(cells):
            return True
        r, c = cells[i]
        for g in range(groups):
            if g in taken[r] or not fits(r, c, g):
                continue
            place[(r, c)] = g
            taken[r].add(g)
            if search(i + 1):
                return True
            del place[(r, c)]
            taken[r].discard(g)
        return False

    if not search(0):
        raise RuntimeError(f"no read order for bank {cols} at P = {parallel}")
    return place


def design_banks(base):
    """Per parallelism: banks[b] (columns in place order) and sched[r, g, lane] (column)."""
    present = base >= 0
    plans = {}
    for parallel in BANK_PARALLELS:
        groups = ROW_WEIGHT // parallel
        if parallel == BANK_PARALLELS[0]:
            finest = bank_cover(present, parallel)
            banks = finest
        else:
            # wider banks are unions of the finest ones, so their row counts hold too
            merge = BANK_PARALLELS[0] // parallel
            banks = [sorted(sum((finest[lane + parallel * m] for m in range(merge)), []))
                     for lane in range(parallel)]
        sched = -np.ones((ROWS, groups, parallel), dtype=np.int64)
        for lane, cols in enumerate(banks):
            place = bank_groups(cols, present, parallel)
            for (r, c), g in place.items():
                sched[r, g, lane] = c
        plans[parallel] = (banks, sched)
    return plans


def check_banks(base, plans):
    present = base >= 0
    for parallel, (banks, sched) in plans.items():
        groups = ROW_WEIGHT // parallel
        bank_of = {}
        for lane, cols in enumerate(banks):
            assert len(cols) <= BANK_PLACES // parallel, "bank size"
            for c in cols:
                assert c not in bank_of, "column in two banks"
                bank_of[c] = lane
        assert sorted(bank_of) == list(range(COLS)), "every column in a bank"
        group_of = -np.ones((ROWS, COLS), dtype=np.int64)
        for r in range(ROWS):
            assert sorted(sched[r].reshape(-1).tolist()) == sorted(np.nonzero(present[r])[0].tolist()), \
                "schedule row"
            for g in range(groups):
                for lane in range(parallel):
                    c = int(sched[r, g, lane])
                    assert bank_of[c] == lane, "circulant outside its lane's bank"
                    group_of[r, c] = g
        for r in range(ROWS):
            nxt = (r + 1) % ROWS
            for c in range(COLS):
                if present[r, c] and present[nxt, c]:
                    assert gap_allowed(group_of[nxt, c] - group_of[r, c], groups), "read order gap"


def banks_text(base, plans):
    out = []
    out.append("// Generated by dv/model/gen_ldpc_table.py; do not edit.")
    out.append("")
    out.append("// Every includer uses only the tables of its own parallelism.")
    out.append("/* verilator lint_off UNUSEDPARAM */")
    out.append("")
    out.append(f"localparam integer DEC_BANK_PLACES = {BANK_PLACES};")
    out.append(f"localparam integer DEC_BANK_NONE = {BANK_NONE};")
    for parallel in BANK_PARALLELS:
        banks, sched = plans[parallel]
        depth = BANK_PLACES // parallel
        place_w = max(1, (depth - 1).bit_length())
        bank_of = [0] * 64
        place_of = [0] * 64
        for lane, cols in enumerate(banks):
            for k, c in enumerate(cols):
                bank_of[c] = lane
                place_of[c] = k
        bank_col = []
        for lane in range(parallel):
            cols = banks[lane] + [BANK_NONE] * (depth - len(banks[lane]))
            bank_col.extend(cols)
        # row 7 is padding, so that a 3-bit row never indexes past the end
        flat = np.concatenate([sched.reshape(-1), np.full(ROW_WEIGHT, BANK_NONE)])
        shifts = [base[r, sched[r, g, l]] for r in range(ROWS) for g in range(ROW_WEIGHT // parallel)
                  for l in range(parallel)] + [0] * ROW_WEIGHT
        places = [place_of[c] for c in flat]
        info_places = [sum(1 for c in banks[lane] if c < INFO_COLS) for lane in range(parallel)]
        name = f"DEC_P{parallel}"
        out.append("")
        out.append(f"// P = {parallel}: {parallel} banks of {depth} places")
        out.append(f"localparam integer {name}_PLACE_W = {place_w};")
        out.append(f"localparam [64*3-1:0] {name}_BANK = " + packed(bank_of, 3, 16, "columns") + ";")
        out.append(f"localparam [64*5-1:0] {name}_PLACE = " + packed(place_of, 5, 16, "columns") + ";")
        out.append(f"localparam [DEC_BANK_PLACES*LDPC_COL_W-1:0] {name}_BANK_COL = "
                   + packed(bank_col, COL_W, depth, "bank") + ";")
        out.append(f"localparam [8*5-1:0] {name}_INFO_PLACES = "
                   + packed(info_places + [0] * (8 - parallel), 5, 8, "banks") + ";")
        out.append(f"localparam [256*LDPC_COL_W-1:0] {name}_SCHED_COL = "
                   + packed(flat, COL_W, 32, "row") + ";")
        out.append(f"localparam [256*5-1:0] {name}_SCHED_PLACE = "
                   + packed(places, 5, 32, "row") + ";")
        out.append(f"localparam [256*LDPC_SHIFT_W-1:0] {name}_SCHED_SHIFT = "
                   + packed(shifts, SHIFT_W, 32, "row") + ";")
    out.append("")
    out.append("/* verilator lint_on UNUSEDPARAM */")
    return "\n".join(out) + "\n"


def read_table(path):
    """Return (base, order) from a generated table file."""
    text = open(path).read()

    def values(name):
        match = re.search(r"localparam\s*\[[^\]]*\]\s*" + name + r"\s*=\s*\{(.*?)\};", text, re.S)
        if match is None:
            raise ValueError(f"{path}: no {name}")
        body = re.sub(r"//[^\n]*", "", match.group(1))
        entries = [int(v) for v in re.findall(r"\d+'d(\d+)", body)]
        return entries[::-1]

    shift = np.array(values("LDPC_BASE_SHIFT"), dtype=np.int64).reshape(COLS, ROWS).T
    mask = np.array(values("LDPC_BASE_MASK"), dtype=bool).reshape(COLS, ROWS).T
    order = np.array(values("LDPC_SCHED_COL"), dtype=np.int64).reshape(ROWS, ROW_WEIGHT)
    sched_shift = np.array(values("LDPC_SCHED_SHIFT"), dtype=np.int64).reshape(ROWS, ROW_WEIGHT)
    base = np.where(mask, shift, -1)
    for r in range(ROWS):
        if not (base[r, order[r]] == sched_shift[r]).all():
            raise ValueError(f"{path}: read order shifts disagree with the base matrix in row {r}")
    check(base, order)
    return base, order


def print_matrix(base, order):
    print("base matrix (shift, -1 for none)")
    for r in range(ROWS):
        print(f"row {r}: " + " ".join(f"{int(v):3d}" for v in base[r]))
    print("read order")
    for r in range(ROWS):
        print(f"row {r}: " + " ".join(f"{int(c):2d}" for c in order[r]))
    deg = (base >= 0).sum(axis=0)
    print("column degrees: info " + " ".join(str(int(d)) for d in deg[:INFO_COLS])
          + " | parity " + " ".join(str(int(d)) for d in deg[INFO_COLS:]))
    print(f"degree-6 info columns {int((deg[:INFO_COLS] == 6).sum())}, "
          f"degree-5 {int((deg[:INFO_COLS] == 5).sum())}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", help="write the table here")
    parser.add_argument("--girth", action="store_true", help="also count 6-cycles and measure girth")
    parser.add_argument("--banks-out", help="write the decoder bank table here")
    args = parser.parse_args()

    base, order = design()
    check(base, order)
    print_matrix(base, order)
    print("checks passed: row weight 32, dual diagonal, no 4-cycles")
    print(f"schedule minimum write-to-read distance {min_distance(order)} slots")
    for parallel in (2, 4, 8):
        print(f"P = {parallel}: same column read again in the next layer after at least "
              f"{min_cycle_distance(order, parallel)} cycles with two codewords alternating")
    if args.girth:
        print(f"base-graph 6-cycles {count_six_cycles(base)}")
        print(f"lifted girth {lifted_girth(base)}")
    plans = design_banks(base)
    check_banks(base, plans)
    for parallel, (banks, _) in plans.items():
        print(f"P = {parallel}: banks of " + " ".join(str(len(b)) for b in banks)
              + " columns, every cycle group on distinct banks")
    if args.banks_out:
        with open(args.banks_out, "w") as f:
            f.write(banks_text(base, plans))
        print(f"wrote {args.banks_out}")
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as f:
            f.write(vh_text(base, order))
        print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
