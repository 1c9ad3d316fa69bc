#!/usr/bin/env python3
# Carlingford-LDPC code design, checks and generated code tables.

import argparse
import os
import subprocess
import sys
import time
import zlib

import galois
import numpy as np

LAYERS = 6
COLUMNS = 72
INFO_COLUMNS = 66
PARITY_COLUMNS = COLUMNS - INFO_COLUMNS
PATTERN_OFFSETS = (0, 1, 3, 4)
PARITY_MIDDLE_ROW = 3
DESIGN_SEED = 8
CODEWORD_SEED = 20261220
CANDIDATE_ROTATIONS = 64

LFSR_DEGREES = (32, 22, 2, 1, 0)
LFSR_BITS = 32
BEAT_BITS = 256
CODEWORDS_PER_PAGE = 4

# Annealing of the greedy shifts by cl_girth_search.c, per Z: seed, moves,
# first and last temperature. The result is kept in cl_shifts_z<Z>.txt because
# the search takes several minutes.
REFINE = {512: (41, 552, 0.05, 0)}
CODE_DIR = os.path.dirname(os.path.abspath(__file__))

STALL_DEPTHS = range(4, 25)
STALL_ITERATIONS = 8

# Penalties for a candidate column: a 4-cycle is never accepted over a
# 6-cycle, and a 6-cycle never over any amount of forbidden-set growth.
PENALTY_4 = 1.0e9
PENALTY_6 = 1.0e6


def pattern_rows(pattern):
    return sorted((pattern + offset) % LAYERS for offset in PATTERN_OFFSETS)


def column_pattern(column):
    return column % 3


def parity_column_entries():
    entries = [{0: 1, PARITY_MIDDLE_ROW: 0, LAYERS - 1: 1}]
    for j in range(1, PARITY_COLUMNS):
        entries.append({j - 1: 0, j: 0})
    return entries


# ---------------------------------------------------------------------------
# Shift design
# ---------------------------------------------------------------------------

class CycleTables:
    """Row-pair difference and two-step path histograms over the placed columns.

    differences[a, b, d] counts columns with s(a) - s(b) = d. paths[a, m, b, d]
    counts ordered pairs of distinct columns (c1 on rows a, m and c2 on rows
    m, b) whose differences add up to d. A new column with s(a) - s(b) = d then
    closes differences[a, b, d] 4-cycles and sum over m of paths[a, m, b, d]
    6-cycles through its rows a and b.
    """

    def __init__(self, z):
        self.z = z
        self.differences = np.zeros((LAYERS, LAYERS, z), np.int64)
        self.paths = np.zeros((LAYERS, LAYERS, LAYERS, z), np.int64)

    def _update_paths(self, column, sign):
        for a in column:
            for m in column:
                if a == m:
                    continue
                shift = (column[a] - column[m]) % self.z
                for b in range(LAYERS):
                    if b in (a, m):
                        continue
                    self.paths[a, m, b] += sign * np.roll(self.differences[m, b], shift)
                    self.paths[b, a, m] += sign * np.roll(self.differences[b, a], shift)

    def _update_differences(self, column, sign):
        for a in column:
            for b in column:
                if a != b:
                    self.differences[a, b, (column[a] - column[b]) % self.z] += sign

    def add(self, column):
        self._update_paths(column, 1)
        self._update_differences(column, 1)

    def remove(self, column):
        self._update_differences(column, -1)
        self._update_paths(column, -1)

    def closed(self, a, b):
        return self.differences[a, b], self.paths[a, :, b].sum(axis=0)

    def forbidden(self):
        return (self.differences > 0) | (self.paths.sum(axis=1) > 0)


def circular_correlation(first, second, z):
    spectrum = np.conj(np.fft.rfft(first)) * np.fft.rfft(second)
    return np.rint(np.fft.irfft(spectrum, n=z))


def pair_penalties(tables, rows, remaining):
    """Penalty of each difference value for every row pair of a new column."""
    z = tables.z
    index = np.arange(z)
    forbidden = tables.forbidden() if remaining is not None else None
    penalties = {}
    for a in rows:
        for b in rows:
            if a >= b:
                continue
            closed_4, closed_6 = tables.closed(a, b)
            penalty = PENALTY_4 * closed_4 + PENALTY_6 * closed_6
            if remaining is not None:
                # growth of the forbidden sets that later columns must avoid
                for first, second, flip in ((a, b, False), (b, a, True)):
                    growth = np.zeros(z)
                    for m in range(LAYERS):
                        if m in (first, second) or remaining[first, m] == 0:
                            continue
                        used = (tables.differences[second, m] > 0).astype(float)
                        free = (~forbidden[first, m]).astype(float)
                        growth += remaining[first, m] * circular_correlation(used, free, z)
                    penalty = penalty + (growth[(-index) % z] if flip else growth)
            penalties[a, b] = penalty.astype(np.float64)
    return penalties


def best_column(tables, rows, rng, remaining, rotations):
    """Exhaustive search over two shift differences for a sample of the third."""
    z = tables.z
    index = np.arange(z)
    penalties = pair_penalties(tables, rows, remaining)
    r0, r1, r2, r3 = rows

    # s(r0) = 0, so d(r0, rk) = -s(rk)
    negate = (-index) % z
    penalty_01 = penalties[r0, r1][negate]
    penalty_02 = penalties[r0, r2][negate]
    penalty_03 = penalties[r0, r3][negate]
    difference = (index[:, None] - index[None, :]) % z
    base = penalties[r2, r3][difference] + penalty_02[:, None] + penalty_03[None, :]

    candidates = index
    if rotations is not None and rotations < z:
        order = np.argsort(penalty_01 + 0.5 * rng.random(z), kind="stable")
        candidates = np.sort(order[:rotations])

    # random tie-break, fixed per column so the seed alone sets the design
    base += 0.25 * rng.random((z, z))
    best_cost = np.inf
    best = None
    for u, jitter in zip(candidates, 0.25 * rng.random(len(candidates))):
        offset_u = (u - index) % z
        cost = (base
                + (penalty_01[u] + jitter)
                + penalties[r1, r2][offset_u][:, None]
                + penalties[r1, r3][offset_u][None, :])
        k = int(np.argmin(cost))
        if cost.flat[k] < best_cost:
            best_cost = float(cost.flat[k])
            best = (int(u),) + divmod(k, z)
    u, v, w = best
    offset = int(rng.integers(z))
    column = {r0: offset, r1: (u + offset) % z, r2: (v + offset) % z, r3: (w + offset) % z}
    return column


def column_cycles(tables, column):
    """4- and 6-cycles through a column that is not in the tables."""
    count_4 = 0
    count_6 = 0
    for a in column:
        for b in column:
            if a < b:
                closed_4, closed_6 = tables.closed(a, b)
                d = (column[a] - column[b]) % tables.z
                count_4 += int(closed_4[d])
                count_6 += int(closed_6[d])
    return count_4, count_6


def repair_entries(tables, info, rng, sweeps):
    """Move single shifts of columns that still close cycles."""
    z = tables.z
    index = np.arange(z)
    for _ in range(sweeps):
        moved = 0
        for i in rng.permutation(len(info)):
            column = info[i]
            tables.remove(column)
            if column_cycles(tables, column) == (0, 0):
                tables.add(column)
                continue
            for row in sorted(column):
                cost = np.zeros(z)
                for other in column:
                    if other == row:
                        continue
                    a, b = min(row, other), max(row, other)
                    closed_4, closed_6 = tables.closed(a, b)
                    d = (index - column[other]) % z
                    if a != row:
                        d = (-d) % z
                    cost += PENALTY_4 * closed_4[d] + closed_6[d]
                current = cost[column[row]]
                choice = int(np.argmin(cost + 0.5 * rng.random(z)))
                if cost[choice] < current:
                    column[row] = choice
                    moved += 1
            tables.add(column)
        if moved == 0:
            break


def design_base_matrix(z):
    rng = np.random.default_rng(DESIGN_SEED)
    tables = CycleTables(z)
    for column in parity_column_entries():
        tables.add(column)

    info = []
    for column_index in range(INFO_COLUMNS):
        remaining = np.zeros((LAYERS, LAYERS))
        for later in range(column_index + 1, INFO_COLUMNS):
            rows = pattern_rows(column_pattern(later))
            for a in rows:
                for b in rows:
                    if a != b:
                        remaining[a, b] += 1
        rows = pattern_rows(column_pattern(column_index))
        column = best_column(tables, rows, rng, remaining, CANDIDATE_ROTATIONS)
        tables.add(column)
        info.append(column)

    repair_entries(tables, info, rng, sweeps=4)

    base = -np.ones((LAYERS, COLUMNS), np.int64)
    for c, column in enumerate(info + parity_column_entries()):
        for row, shift in column.items():
            base[row, c] = shift
    return base


def shifts_path(z):
    return os.path.join(CODE_DIR, f"cl_shifts_z{z}.txt")


def refine_base_matrix(base, z, work_dir):
    """Anneal the shifts with the C search and store the result."""
    seed, moves, first, last = REFINE[z]
    os.makedirs(work_dir, exist_ok=True)
    binary = os.path.join(work_dir, "cl_girth_search")
    subprocess.run(["cc", "-O2", "-o", binary, os.path.join(CODE_DIR, "cl_girth_search.c"), "-lm"],
                   check=True)
    text = f"{z}\n" + "".join(" ".join(str(int(v)) for v in row) + "\n" for row in base)
    result = subprocess.run([binary, str(seed), str(moves), str(first), str(last)],
                            input=text, capture_output=True, text=True, check=True)
    with open(shifts_path(z), "w") as handle:
        handle.write(shifts_header(z) + result.stdout)
    return load_base_matrix(z)


def shifts_header(z):
    seed, moves, first, last = REFINE[z]
    return (f"# Generated by dv/code/cl_girth_search.c {seed} {moves} {first} {last}"
            f" from the design of dv/code/cl_code_design.py --z {z}. Do not edit.\n")


def load_base_matrix(z):
    with open(shifts_path(z)) as handle:
        lines = handle.readlines()
    # A stored result from other search parameters is stale.
    if lines[0] != shifts_header(z):
        raise ValueError(f"{shifts_path(z)} was not written with the search parameters {REFINE[z]}")
    lines = [line for line in lines if not line.startswith("#")]
    if int(lines[0]) != z:
        raise ValueError(f"{shifts_path(z)} is for Z = {lines[0].strip()}")
    return np.array([[int(v) for v in line.split()] for line in lines[1:1 + LAYERS]], np.int64)


# ---------------------------------------------------------------------------
# Structure checks
# ---------------------------------------------------------------------------

def check_structure(base, z):
    failures = []
    for c in range(INFO_COLUMNS):
        rows = list(np.nonzero(base[:, c] >= 0)[0])
        if rows != pattern_rows(column_pattern(c)):
            failures.append(f"column {c} rows {rows}")
    for j, column in enumerate(parity_column_entries()):
        for row in range(LAYERS):
            expected = column.get(row, -1)
            if base[row, INFO_COLUMNS + j] != expected:
                failures.append(f"parity column {INFO_COLUMNS + j} row {row}")
    if np.any(base >= z) or np.any(base < -1):
        failures.append("shift out of range")
    edges = int(np.sum(base >= 0))
    if edges != 277:
        failures.append(f"{edges} circulants")
    patterns = [sum(1 for c in range(INFO_COLUMNS) if column_pattern(c) == a) for a in range(3)]
    if patterns != [22, 22, 22]:
        failures.append(f"pattern counts {patterns}")
    return failures


# ---------------------------------------------------------------------------
# Girth, base level
# ---------------------------------------------------------------------------

def base_cycles(base, z):
    """Block 4- and 6-cycles whose alternating shift sum is 0 mod Z."""
    def columns_with(a, b):
        return np.nonzero((base[a] >= 0) & (base[b] >= 0))[0]

    count_4 = 0
    for a in range(LAYERS):
        for b in range(a + 1, LAYERS):
            shared = columns_with(a, b)
            d = (base[a, shared] - base[b, shared]) % z
            _, counts = np.unique(d, return_counts=True)
            count_4 += int(np.sum(counts * (counts - 1) // 2))

    count_6 = 0
    per_column = np.zeros(COLUMNS, np.int64)
    for a in range(LAYERS):
        for b in range(a + 1, LAYERS):
            for m in range(b + 1, LAYERS):
                c_ab = columns_with(a, b)
                c_bm = columns_with(b, m)
                c_ma = columns_with(m, a)
                d_ab = (base[a, c_ab] - base[b, c_ab]) % z
                d_bm = (base[b, c_bm] - base[m, c_bm]) % z
                d_ma = (base[m, c_ma] - base[a, c_ma]) % z
                total = (d_ab[:, None, None] + d_bm[None, :, None] + d_ma[None, None, :]) % z
                distinct = ((c_ab[:, None, None] != c_bm[None, :, None])
                            & (c_bm[None, :, None] != c_ma[None, None, :])
                            & (c_ab[:, None, None] != c_ma[None, None, :]))
                hits = np.argwhere((total == 0) & distinct)
                count_6 += len(hits)
                for i, j, k in hits:
                    per_column[c_ab[i]] += 1
                    per_column[c_bm[j]] += 1
                    per_column[c_ma[k]] += 1
    return count_4, count_6, per_column


# ---------------------------------------------------------------------------
# Girth, expanded graph
# ---------------------------------------------------------------------------

def edge_arrays(base):
    layers, columns = np.nonzero(base >= 0)
    return layers, columns, base[layers, columns]


def expanded_adjacency(base, z):
    layers, columns, shifts = edge_arrays(base)
    rows = np.arange(z)
    check = (layers[:, None] * z + rows[None, :]).ravel()
    variable = (columns[:, None] * z + (rows[None, :] + shifts[:, None]) % z).ravel()
    return check, variable


def csr(keys, values, count):
    order = np.argsort(keys, kind="stable")
    pointer = np.zeros(count + 1, np.int64)
    np.add.at(pointer, keys + 1, 1)
    return np.cumsum(pointer), values[order]


def expanded_girth(base, z, max_level=5):
    """Shortest cycle by BFS from node 0 of every column of the expanded graph.

    Every cycle can be rotated so that it passes node 0 of one of its columns,
    so the minimum over the 72 roots is the girth. When the girth is 6 the
    number of 6-cycles through each root is counted from the length-3 paths.
    """
    check, variable = expanded_adjacency(base, z)
    variables = COLUMNS * z
    checks = LAYERS * z
    var_pointer, var_neighbours = csr(variable, check, variables)
    check_pointer, check_neighbours = csr(check, variable, checks)

    def expand(nodes, parents, pointer, neighbours):
        start = pointer[nodes]
        degree = pointer[nodes + 1] - start
        owner = np.repeat(np.arange(len(nodes)), degree)
        offsets = np.arange(degree.sum()) - np.repeat(np.cumsum(degree) - degree, degree)
        found = neighbours[np.repeat(start, degree) + offsets]
        keep = found != parents[owner]
        return found[keep], np.repeat(nodes, degree)[keep], owner[keep]

    girth = None
    six_cycles = np.zeros(COLUMNS, np.int64)
    for c in range(COLUMNS):
        nodes = np.array([c * z])
        parents = np.array([-1])
        multiplicity = np.array([1])
        for level in range(1, max_level + 1):
            is_variable = level % 2 == 1
            pointer, neighbours = (var_pointer, var_neighbours) if is_variable else (check_pointer, check_neighbours)
            found, came_from, owner = expand(nodes, parents, pointer, neighbours)
            paths = multiplicity[owner]
            unique, inverse, counts = np.unique(found, return_inverse=True, return_counts=True)
            if np.any(counts > 1):
                length = 2 * level
                if girth is None or length < girth:
                    girth = length
                if level == 3:
                    path_counts = np.bincount(inverse, weights=paths).astype(np.int64)
                    six_cycles[c] = int(np.sum(path_counts * (path_counts - 1) // 2))
                break
            nodes = unique
            parents = np.empty_like(unique)
            parents[inverse] = came_from
            multiplicity = np.ones(len(unique), np.int64)
    return girth, six_cycles


# ---------------------------------------------------------------------------
# Rank
# ---------------------------------------------------------------------------

def expanded_matrix_bits(base, z, columns):
    """Rows of H restricted to the given block columns, bit-packed."""
    check, variable = expanded_adjacency(base, z)
    position = {c: i for i, c in enumerate(columns)}
    keep = np.isin(variable // z, columns)
    local = np.array([position[c] for c in variable[keep] // z]) * z + variable[keep] % z
    width = len(columns) * z
    dense = np.zeros((LAYERS * z, width), np.uint8)
    dense[check[keep], local] = 1
    return dense


def gf2_rank(dense):
    """Gaussian elimination over GF(2) on 64-bit packed rows."""
    rows, width = dense.shape
    padded = np.zeros((rows, (width + 63) // 64 * 64), np.uint8)
    padded[:, :width] = dense
    packed = np.packbits(padded, axis=1, bitorder="little").view(np.uint64).copy()
    rank = 0
    for column in range(width):
        word, bit = divmod(column, 64)
        mask = np.uint64(1) << np.uint64(bit)
        candidates = np.nonzero(packed[rank:, word] & mask)[0]
        if len(candidates) == 0:
            continue
        pivot = rank + candidates[0]
        if pivot != rank:
            packed[[rank, pivot]] = packed[[pivot, rank]]
        below = rank + 1 + np.nonzero(packed[rank + 1:, word] & mask)[0]
        if len(below):
            packed[below, word:] ^= packed[rank, word:]
        rank += 1
        if rank == rows:
            break
    return rank


def rank_checks(base, z):
    results = {}
    parity = list(range(INFO_COLUMNS, COLUMNS))
    results["parity part rank"] = gf2_rank(expanded_matrix_bits(base, z, parity))
    results["H rank"] = gf2_rank(expanded_matrix_bits(base, z, list(range(COLUMNS))))

    # For Z a power of two, GF(2)[x]/(x^Z + 1) is local with residue field
    # GF(2), so an expanded block matrix has full row rank exactly when the
    # 0/1 base pattern (every circulant evaluated at x = 1) does.
    GF = galois.GF(2)
    pattern = GF((base >= 0).astype(np.uint8))
    results["base pattern rank (galois)"] = int(np.linalg.matrix_rank(pattern))
    results["base parity pattern rank (galois)"] = int(np.linalg.matrix_rank(pattern[:, INFO_COLUMNS:]))
    if z <= 256:
        parity_dense = GF(expanded_matrix_bits(base, z, parity))
        results["parity part rank (galois)"] = int(np.linalg.matrix_rank(parity_dense))
    return results


# ---------------------------------------------------------------------------
# Encoder
# ---------------------------------------------------------------------------

def rotate(bits, shift):
    """Circulant product: row r of the result is bit (r + shift) mod Z."""
    return np.roll(bits, -int(shift))


def encode(base, z, info_bits):
    """Systematic encoding by back-substitution through the dual diagonal."""
    info = info_bits.reshape(INFO_COLUMNS, z)
    layer_sums = np.zeros((LAYERS, z), np.uint8)
    for k in range(LAYERS):
        for c in np.nonzero(base[k, :INFO_COLUMNS] >= 0)[0]:
            layer_sums[k] ^= rotate(info[c], base[k, c])

    parity = np.zeros((PARITY_COLUMNS, z), np.uint8)
    parity[0] = np.bitwise_xor.reduce(layer_sums, axis=0)
    parity[1] = layer_sums[0] ^ rotate(parity[0], base[0, INFO_COLUMNS])
    for j in range(1, PARITY_COLUMNS - 1):
        parity[j + 1] = layer_sums[j] ^ parity[j]
        if j == PARITY_MIDDLE_ROW:
            parity[j + 1] ^= rotate(parity[0], base[j, INFO_COLUMNS])
    return np.concatenate([info.ravel(), parity.ravel()])


def syndrome(base, z, codeword):
    check, variable = expanded_adjacency(base, z)
    return np.bincount(check, weights=codeword[variable], minlength=LAYERS * z).astype(np.int64) % 2


# ---------------------------------------------------------------------------
# Codeword layout and test codewords
# ---------------------------------------------------------------------------

def layout(z):
    return {
        "data_bytes": 8 * z,
        "metadata_bytes": z // 8,
        "crc_offset": 65 * z // 8,
        "shortened_first_bit": 65 * z + 32,
        "shortened_last_bit": 66 * z - 1,
        "codeword_bytes": 9 * z,
    }


def build_codeword(base, z, data, metadata):
    shape = layout(z)
    payload = bytes(data) + bytes(metadata)
    crc = zlib.crc32(payload) & 0xFFFFFFFF
    info_bytes = np.zeros(INFO_COLUMNS * z // 8, np.uint8)
    info_bytes[:len(payload)] = np.frombuffer(payload, np.uint8)
    info_bytes[shape["crc_offset"]:shape["crc_offset"] + 4] = np.frombuffer(crc.to_bytes(4, "little"), np.uint8)
    info_bits = np.unpackbits(info_bytes, bitorder="little")
    codeword = encode(base, z, info_bits)
    return np.packbits(codeword, bitorder="little"), codeword


def test_codewords(base, z):
    shape = layout(z)
    rng = np.random.default_rng(CODEWORD_SEED + z)
    words = []
    for index in range(CODEWORDS_PER_PAGE):
        data = rng.integers(0, 256, shape["data_bytes"], dtype=np.uint8)
        metadata = rng.integers(0, 256, shape["metadata_bytes"], dtype=np.uint8)
        if index == 1:
            data[:] = 0
        words.append(build_codeword(base, z, data, metadata))
    return words


def xor_constant(base, z):
    """Codeword of an all-zero payload with its CRC, added to an even XOR rebuild."""
    shape = layout(z)
    return build_codeword(base, z, np.zeros(shape["data_bytes"], np.uint8),
                          np.zeros(shape["metadata_bytes"], np.uint8))


def column_values(codeword_bits, z):
    """Column c as an integer whose bit i is codeword bit c Z + i."""
    columns = codeword_bits.reshape(COLUMNS, z)
    return [int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little") for column in columns]


def check_codeword(base, z, codeword_bytes, codeword_bits):
    shape = layout(z)
    failures = []
    if np.any(syndrome(base, z, codeword_bits)):
        failures.append("nonzero syndrome")
    payload = codeword_bytes[:shape["crc_offset"]].tobytes()
    stored = int.from_bytes(codeword_bytes[shape["crc_offset"]:shape["crc_offset"] + 4].tobytes(), "little")
    if zlib.crc32(payload) & 0xFFFFFFFF != stored:
        failures.append("CRC mismatch")
    if np.any(codeword_bits[shape["shortened_first_bit"]:shape["shortened_last_bit"] + 1]):
        failures.append("shortened bits not zero")
    if len(codeword_bytes) != shape["codeword_bytes"]:
        failures.append("wrong length")
    return failures


# ---------------------------------------------------------------------------
# Descrambler constants
# ---------------------------------------------------------------------------

def keystream_masks(count):
    """Mask j gives keystream bit k(n + j) as the parity of (mask & S(n))."""
    masks = [1 << j for j in range(LFSR_BITS)]
    taps = [d for d in LFSR_DEGREES if d < LFSR_BITS]
    while len(masks) < count:
        n = len(masks) - LFSR_BITS
        value = 0
        for tap in taps:
            value ^= masks[n + tap]
        masks.append(value)
    return masks


def parity(value):
    return value.bit_count() & 1


def compose(first, second):
    """Matrix of the map 'apply first, then second' (rows are masks)."""
    result = []
    for row in second:
        value = 0
        for i in range(LFSR_BITS):
            if (row >> i) & 1:
                value ^= first[i]
        result.append(value)
    return result


def advance_matrix(steps):
    one_step = keystream_masks(LFSR_BITS + 1)[1:LFSR_BITS + 1]
    result = [1 << j for j in range(LFSR_BITS)]
    power = one_step
    while steps:
        if steps & 1:
            result = compose(result, power)
        power = compose(power, power)
        steps >>= 1
    return result


def apply_matrix(matrix, state):
    value = 0
    for j, row in enumerate(matrix):
        value |= parity(row & state) << j
    return value


def lfsr_tables(z):
    codeword_bits = COLUMNS * z
    masks = keystream_masks(BEAT_BITS + LFSR_BITS)
    output = masks[:BEAT_BITS]
    step = masks[BEAT_BITS:BEAT_BITS + LFSR_BITS]
    jump = [advance_matrix(c * codeword_bits) for c in range(CODEWORDS_PER_PAGE)]
    return output, step, jump


def check_lfsr(z, output, step, jump):
    failures = []
    poly = galois.Poly.Degrees(list(LFSR_DEGREES))
    if not poly.is_primitive():
        failures.append("polynomial not primitive")

    codeword_bits = COLUMNS * z
    total = CODEWORDS_PER_PAGE * codeword_bits
    for seed in (0x00000001, 0xC0FFEE11, 0x8BADF00D):
        stream = [(seed >> j) & 1 for j in range(LFSR_BITS)]
        for n in range(total - LFSR_BITS):
            stream.append(stream[n + 22] ^ stream[n + 2] ^ stream[n + 1] ^ stream[n])
        for c in range(CODEWORDS_PER_PAGE):
            state = apply_matrix(jump[c], seed)
            for beat in range(codeword_bits // BEAT_BITS):
                start = c * codeword_bits + beat * BEAT_BITS
                expected = stream[start:start + BEAT_BITS]
                got = [parity(mask & state) for mask in output]
                if got != expected:
                    failures.append(f"seed {seed:08x} codeword {c} beat {beat}")
                    break
                state = apply_matrix(step, state)
    return failures


# ---------------------------------------------------------------------------
# Layer schedule and stalls
# ---------------------------------------------------------------------------

def layer_columns(base, k):
    return [int(c) for c in np.nonzero(base[k] >= 0)[0]]


def layer_orders(base):
    """Columns shared with the next layer first, those shared with the previous last."""
    orders = []
    for k in range(LAYERS):
        own = set(layer_columns(base, k))
        following = set(layer_columns(base, (k + 1) % LAYERS))
        preceding = set(layer_columns(base, (k - 1) % LAYERS))
        if own & following & preceding:
            raise ValueError(f"layer {k} has a column shared with both neighbours")
        first = sorted(own & following)
        last = sorted(own & preceding)
        middle = sorted(own - following - preceding)
        orders.append(first + middle + last)
    return orders


def simulate_schedule(orders, depth, iterations=STALL_ITERATIONS):
    """Cycle model of the layered engine, one circulant per cycle.

    Phase 1 reads a layer's columns in order and stalls a read until the cycle
    after the pending write of that column. Phase 2 writes the same order from
    max(last read + depth, previous layer's last write + 1).
    """
    last_write = {}
    next_read = 0
    previous_write_end = -1
    layer_starts = []
    stalls = []
    fifo_events = []
    for _ in range(iterations):
        iteration_stalls = 0
        for order in orders:
            reads = []
            for column in order:
                cycle = next_read
                pending = last_write.get(column)
                if pending is not None and pending >= cycle:
                    iteration_stalls += pending + 1 - cycle
                    cycle = pending + 1
                reads.append(cycle)
                next_read = cycle + 1
            layer_starts.append(reads[0])
            write_start = max(reads[-1] + depth, previous_write_end + 1)
            for position, column in enumerate(order):
                last_write[column] = write_start + position
                fifo_events.append((reads[position], 1))
                fifo_events.append((write_start + position, -1))
            previous_write_end = write_start + len(order) - 1
        stalls.append(iteration_stalls)

    # Q FIFO: pushed at the read, popped at the write
    occupancy = 0
    peak = 0
    for _, delta in sorted(fifo_events, key=lambda event: (event[0], event[1])):
        occupancy += delta
        peak = max(peak, occupancy)

    iteration_starts = layer_starts[::LAYERS]
    steady = iterations - 2
    return {
        "first_stalls": stalls[0],
        "stalls": stalls[steady],
        "cycles": iteration_starts[steady + 1] - iteration_starts[steady],
        "fifo_peak": peak,
    }


def stall_table(base):
    orders = layer_orders(base)
    return [(depth, simulate_schedule(orders, depth)) for depth in STALL_DEPTHS]


# ---------------------------------------------------------------------------
# Generated files
# ---------------------------------------------------------------------------

def edge_list(base):
    orders = layer_orders(base)
    edges = []
    for k, order in enumerate(orders):
        following = set(layer_columns(base, (k + 1) % LAYERS))
        preceding = set(layer_columns(base, (k - 1) % LAYERS))
        for position, column in enumerate(order):
            edges.append({
                "layer": k,
                "column": column,
                "shift": int(base[k, column]),
                "position": position,
                "next_shared": int(column in following),
                "previous_shared": int(column in preceding),
                "last": int(position == len(order) - 1),
            })
    return orders, edges


def chunks(values, size):
    return [values[i:i + size] for i in range(0, len(values), size)]


def sv_array(declaration, values, per_line, indent="    "):
    lines = [f"  {declaration} = '{{"]
    groups = chunks(values, per_line)
    for i, group in enumerate(groups):
        tail = "," if i < len(groups) - 1 else ""
        lines.append(indent + ", ".join(group) + tail)
    lines.append("  };")
    return lines


def sv_layered_array(declaration, edges, field, literal):
    lines = [f"  {declaration} = '{{"]
    for k in range(LAYERS):
        values = [literal(edge[field]) for edge in edges if edge["layer"] == k]
        lines.append(f"    // layer {k}")
        groups = chunks(values, 16)
        for i, group in enumerate(groups):
            tail = "," if (k < LAYERS - 1 or i < len(groups) - 1) else ""
            lines.append("    " + ", ".join(group) + tail)
    lines.append("  };")
    return lines


def generate_sv(z, base, edges, output, step, jump, constant):
    z_bits = z.bit_length() - 1
    layer_edges = [sum(1 for e in edges if e["layer"] == k) for k in range(LAYERS)]
    layer_start = [sum(layer_edges[:k]) for k in range(LAYERS)]
    hex32 = lambda value: f"32'h{value:08x}"
    lines = [
        f"// Generated by dv/code/cl_code_design.py --z {z}. Do not edit.",
        "package cl_code_pkg;",
        "",
        f"  localparam int unsigned CL_Z = {z};",
        f"  localparam int unsigned CL_Z_BITS = {z_bits};",
        f"  localparam int unsigned CL_LAYERS = {LAYERS};",
        f"  localparam int unsigned CL_COLUMNS = {COLUMNS};",
        f"  localparam int unsigned CL_INFO_COLUMNS = {INFO_COLUMNS};",
        f"  localparam int unsigned CL_EDGES = {len(edges)};",
        f"  localparam int unsigned CL_MAX_LAYER_EDGES = {max(layer_edges)};",
        "  localparam int unsigned CL_LAYER_EDGES[CL_LAYERS] = '{"
        + ", ".join(str(v) for v in layer_edges) + "};",
        "  localparam int unsigned CL_LAYER_START[CL_LAYERS] = '{"
        + ", ".join(str(v) for v in layer_start) + "};",
        "",
        "  // verilog_format: off",
        "  // Edges in processing order",
    ]
    lines += sv_layered_array("localparam logic [6:0] CL_EDGE_COLUMN [CL_EDGES]", edges, "column",
                              lambda v: f"7'd{v}")
    lines += sv_layered_array("localparam logic [CL_Z_BITS-1:0] CL_EDGE_SHIFT [CL_EDGES]", edges, "shift",
                              lambda v: f"{z_bits}'d{v}")
    lines += sv_layered_array("localparam logic [5:0] CL_EDGE_POSITION [CL_EDGES]", edges, "position",
                              lambda v: f"6'd{v}")
    lines += ["", "  // Layer of each edge"]
    lines += sv_layered_array("localparam logic [2:0] CL_EDGE_LAYER [CL_EDGES]", edges, "layer",
                              lambda v: f"3'd{v}")
    lines += ["", "  // Column read again by the next layer"]
    lines += sv_layered_array("localparam logic CL_EDGE_NEXT_SHARED [CL_EDGES]", edges, "next_shared",
                              lambda v: f"1'b{v}")
    lines += ["", "  // Column written by the previous layer"]
    lines += sv_layered_array("localparam logic CL_EDGE_PREVIOUS_SHARED [CL_EDGES]", edges, "previous_shared",
                              lambda v: f"1'b{v}")
    lines += ["", "  // Last edge of its layer"]
    lines += sv_layered_array("localparam logic CL_EDGE_LAST [CL_EDGES]", edges, "last",
                              lambda v: f"1'b{v}")
    lines += ["", "  // Descrambler: keystream bit j of a beat"]
    lines += sv_array("localparam logic [31:0] CL_LFSR_OUT [256]", [hex32(v) for v in output], 8)
    lines += ["", "  // Descrambler: state 256 bits on"]
    lines += sv_array("localparam logic [31:0] CL_LFSR_STEP [32]", [hex32(v) for v in step], 8)
    lines += ["", "  // Descrambler: state at the start of codeword k"]
    lines.append("  localparam logic [31:0] CL_LFSR_JUMP [4][32] = '{")
    for c, matrix in enumerate(jump):
        lines.append("    '{")
        groups = chunks([hex32(v) for v in matrix], 8)
        for i, group in enumerate(groups):
            tail = "," if i < len(groups) - 1 else ""
            lines.append("      " + ", ".join(group) + tail)
        lines.append("    }" + ("," if c < len(jump) - 1 else ""))
    lines += ["  };", "", "  // XOR rebuild constant: codeword of an all-zero payload, column c"]
    digits = z // 4
    lines += sv_array("localparam logic [CL_Z-1:0] CL_XOR_K [CL_COLUMNS]",
                      [f"{z}'h{value:0{digits}x}" for value in column_values(constant[1], z)], 1)
    lines += ["  // verilog_format: on", "", "endpackage", ""]
    return "\n".join(lines)


def c_array(declaration, values, per_line):
    lines = [f"{declaration} = {{"]
    for group in chunks(values, per_line):
        lines.append("    " + ", ".join(group) + ",")
    lines.append("};")
    return lines


def generate_c(z, base, edges, output, step, jump, constant):
    z_bits = z.bit_length() - 1
    guard = f"CL_CODE_Z{z}_H"
    layer_edges = [sum(1 for e in edges if e["layer"] == k) for k in range(LAYERS)]
    layer_start = [sum(layer_edges[:k]) for k in range(LAYERS)]
    hex32 = lambda value: f"0x{value:08x}u"
    field = lambda name: [str(e[name]) for e in edges]
    lines = [
        f"// Generated by dv/code/cl_code_design.py --z {z}. Do not edit.",
        f"#ifndef {guard}",
        f"#define {guard}",
        "",
        "#include <stdint.h>",
        "",
        f"#define CL_Z {z}",
        f"#define CL_Z_BITS {z_bits}",
        f"#define CL_LAYERS {LAYERS}",
        f"#define CL_COLUMNS {COLUMNS}",
        f"#define CL_INFO_COLUMNS {INFO_COLUMNS}",
        f"#define CL_EDGES {len(edges)}",
        f"#define CL_MAX_LAYER_EDGES {max(layer_edges)}",
        "",
        "static const uint16_t CL_LAYER_EDGES[CL_LAYERS] = {" + ", ".join(map(str, layer_edges)) + "};",
        "static const uint16_t CL_LAYER_START[CL_LAYERS] = {" + ", ".join(map(str, layer_start)) + "};",
        "",
        "// Edges in processing order",
    ]
    lines += c_array("static const uint8_t CL_EDGE_COLUMN[CL_EDGES]", field("column"), 16)
    lines += c_array("static const uint16_t CL_EDGE_SHIFT[CL_EDGES]", field("shift"), 16)
    lines += c_array("static const uint8_t CL_EDGE_POSITION[CL_EDGES]", field("position"), 16)
    lines += ["", "// Layer of each edge"]
    lines += c_array("static const uint8_t CL_EDGE_LAYER[CL_EDGES]", field("layer"), 24)
    lines += ["// Column read again by the next layer"]
    lines += c_array("static const uint8_t CL_EDGE_NEXT_SHARED[CL_EDGES]", field("next_shared"), 24)
    lines += ["// Column written by the previous layer"]
    lines += c_array("static const uint8_t CL_EDGE_PREVIOUS_SHARED[CL_EDGES]", field("previous_shared"), 24)
    lines += ["// Last edge of its layer"]
    lines += c_array("static const uint8_t CL_EDGE_LAST[CL_EDGES]", field("last"), 24)
    lines += ["", "// Descrambler"]
    lines += c_array("static const uint32_t CL_LFSR_OUT[256]", [hex32(v) for v in output], 6)
    lines += c_array("static const uint32_t CL_LFSR_STEP[32]", [hex32(v) for v in step], 6)
    lines.append("static const uint32_t CL_LFSR_JUMP[4][32] = {")
    for matrix in jump:
        lines.append("    {")
        for group in chunks([hex32(v) for v in matrix], 6):
            lines.append("        " + ", ".join(group) + ",")
        lines.append("    },")
    lines.append("};")
    lines += ["", "// Base matrix, -1 for an empty circulant"]
    lines.append("static const int16_t CL_BASE_SHIFT[CL_LAYERS][CL_COLUMNS] = {")
    for k in range(LAYERS):
        lines.append("    {")
        for group in chunks([str(int(v)) for v in base[k]], 18):
            lines.append("        " + ", ".join(group) + ",")
        lines.append("    },")
    lines += ["};", "", "// XOR rebuild constant: codeword of an all-zero payload, in bytes"]
    lines += c_array(f"static const uint8_t CL_XOR_K[{len(constant[0])}]",
                     [f"0x{v:02x}" for v in constant[0].tolist()], 16)
    lines += ["", f"#endif  // {guard}", ""]
    return "\n".join(lines)


def generate_cases(words):
    return "".join(codeword_bytes.tobytes().hex() + "\n" for codeword_bytes, _ in words)


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------

def print_base(base):
    print("base matrix (layer: shifts, - for empty)")
    for k in range(LAYERS):
        print(f"  {k}: " + " ".join("-" if v < 0 else str(int(v)) for v in base[k]))


def print_orders(base):
    print("per-layer column order (shared with next | unshared | shared with previous)")
    for k in range(LAYERS):
        own = set(layer_columns(base, k))
        following = set(layer_columns(base, (k + 1) % LAYERS))
        preceding = set(layer_columns(base, (k - 1) % LAYERS))
        first = sorted(own & following)
        last = sorted(own & preceding)
        middle = sorted(own - following - preceding)
        print(f"  layer {k}: {len(own)} edges, {len(first)} | {middle} | {len(last)}")


def print_stalls(table):
    print("stalls (steady state after several iterations)")
    print("   D  stall/iter  cycles/iter  first-iter stalls  Q FIFO peak")
    for depth, result in table:
        print(f"  {depth:2d}  {result['stalls']:10d}  {result['cycles']:11d}  "
              f"{result['first_stalls']:17d}  {result['fifo_peak']:11d}")


def main():
    parser = argparse.ArgumentParser(description="Design and check the Carlingford-LDPC code.")
    parser.add_argument("--z", type=int, required=True, choices=(256, 512))
    parser.add_argument("--out-sv", required=True)
    parser.add_argument("--out-c", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--check", action="store_true",
                        help="compare with the files on disk instead of writing them")
    parser.add_argument("--refine", action="store_true",
                        help="rerun the shift annealing and rewrite its stored result")
    parser.add_argument("--work", default="build/code",
                        help="folder for the compiled search")
    args = parser.parse_args()
    z = args.z
    started = time.time()
    failures = []

    # Design
    base = design_base_matrix(z)
    design_time = time.time() - started
    print(f"Z = {z}, design seed {DESIGN_SEED}, design {design_time:.1f} s")
    if z in REFINE:
        greedy_4, greedy_6, _ = base_cycles(base, z)
        print(f"greedy design: {greedy_4} block 4-cycles and {greedy_6} block 6-cycles closed")
        if args.refine:
            base = refine_base_matrix(base, z, args.work)
            print(f"annealing {REFINE[z]} wrote {shifts_path(z)}")
        else:
            base = load_base_matrix(z)
            print(f"annealed shifts from {shifts_path(z)}")
    print_base(base)
    failures += [f"structure: {f}" for f in check_structure(base, z)]

    # Girth
    count_4, count_6, per_column = base_cycles(base, z)
    girth, through_root = expanded_girth(base, z)
    base_girth = 4 if count_4 else (6 if count_6 else 8)
    print(f"base level: {count_4} block 4-cycles and {count_6} block 6-cycles with zero shift sum")
    print(f"expanded graph: girth {girth}, {int(through_root.sum()) // 3} 6-cycle classes "
          f"({int(through_root.sum()) // 3 * z} 6-cycles)")
    if count_4:
        failures.append("4-cycles present")
    if base_girth == 8 and (girth is None or girth < 8):
        failures.append("expanded girth below the base-level figure")
    if base_girth < 8 and girth != base_girth:
        failures.append(f"expanded girth {girth} differs from base level {base_girth}")
    if base_girth == 6 and not np.array_equal(per_column, through_root):
        failures.append("6-cycle counts per column differ between base level and expanded graph")
    if base_girth < 8:
        print(f"NOTE: girth {base_girth} is below the target of 8")

    # Rank
    ranks = rank_checks(base, z)
    for name, value in ranks.items():
        print(f"{name}: {value}")
    if ranks["parity part rank"] != LAYERS * z or ranks["H rank"] != LAYERS * z:
        failures.append("expanded rank below 6Z")
    if ranks["base pattern rank (galois)"] != LAYERS or ranks["base parity pattern rank (galois)"] != LAYERS:
        failures.append("base pattern rank below 6")
    if ranks.get("parity part rank (galois)", LAYERS * z) != LAYERS * z:
        failures.append("galois parity rank below 6Z")

    # Encoder
    rng = np.random.default_rng(1)
    for _ in range(8):
        info = rng.integers(0, 2, INFO_COLUMNS * z, dtype=np.uint8)
        if np.any(syndrome(base, z, encode(base, z, info))):
            failures.append("encoder: random information gives a nonzero syndrome")
            break
    flipped = encode(base, z, rng.integers(0, 2, INFO_COLUMNS * z, dtype=np.uint8))
    flipped[(COLUMNS - 1) * z] ^= 1
    if not np.any(syndrome(base, z, flipped)):
        failures.append("syndrome check misses a single bit error")
    words = test_codewords(base, z)
    for index, (codeword_bytes, codeword_bits) in enumerate(words):
        failures += [f"codeword {index}: {f}" for f in check_codeword(base, z, codeword_bytes, codeword_bits)]
    print(f"encoder: 8 random words and {len(words)} test codewords checked with H c = 0")
    constant = xor_constant(base, z)
    constant_failures = check_codeword(base, z, constant[0], constant[1])
    if np.any(constant[1][:65 * z]):
        constant_failures.append("payload not zero")
    failures += [f"XOR constant: {f}" for f in constant_failures]
    print("XOR constant: zero payload, CRC of zeros, H c = 0"
          if not constant_failures else "XOR constant: FAILED")

    # Descrambler
    output, step, jump = lfsr_tables(z)
    lfsr_failures = check_lfsr(z, output, step, jump)
    failures += [f"lfsr: {f}" for f in lfsr_failures]
    print("descrambler: polynomial primitive, beat matrices match a bit-serial LFSR"
          if not lfsr_failures else "descrambler: FAILED")

    # Schedule
    print_orders(base)
    table = stall_table(base)
    print_stalls(table)

    # Generated files
    _, edges = edge_list(base)
    outputs = {
        args.out_sv: generate_sv(z, base, edges, output, step, jump, constant),
        args.out_c: generate_c(z, base, edges, output, step, jump, constant),
        args.cases: generate_cases(words),
    }
    for path, text in outputs.items():
        if args.check:
            try:
                with open(path) as handle:
                    committed = handle.read()
            except OSError as error:
                failures.append(f"{path}: {error}")
                continue
            if committed != text:
                failures.append(f"{path} differs from the design")
            else:
                print(f"{path} is current")
        else:
            with open(path, "w") as handle:
                handle.write(text)
            print(f"wrote {path}")

    print(f"total {time.time() - started:.1f} s")
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    print("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
