"""Base graphs and lifting sizes"""
from functools import lru_cache
from importlib import resources

import numpy as np

# Lifting-size sets of TS 38.212 Table 5.3.2-1, indexed by iLS
LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)

LIFTING_SIZES = tuple(sorted(z for group in LIFTING_SETS for z in group))

ROWS = {1: 46, 2: 42}
COLUMNS = {1: 68, 2: 52}
SYSTEMATIC = {1: 22, 2: 10}


def set_index(zc):
    for ils, group in enumerate(LIFTING_SETS):
        if zc in group:
            return ils
    raise ValueError(f"{zc} is not a lifting size")


@lru_cache(maxsize=None)
def _table(bg):
    # The V tables of TS 38.212 Tables 5.3.2-2 and 5.3.2-3 are read from the copy that py3gpp ships.
    text = resources.files("py3gpp.codes").joinpath(f"bg{bg}.csv").read_text()
    table = np.full((ROWS[bg], COLUMNS[bg], 8), -1, dtype=np.int64)
    row = 0
    for line in text.splitlines()[2:]:
        fields = line.split(";")
        if not fields[1].strip():
            continue
        if fields[0].strip():
            row = int(fields[0])
        table[row, int(fields[1])] = [int(v) for v in fields[2:10]]
    return table


@lru_cache(maxsize=None)
def edges(bg):
    """Row, column and V per set of every edge, in row-major order."""
    table = _table(bg)
    out = []
    for row in range(ROWS[bg]):
        for col in range(COLUMNS[bg]):
            if table[row, col, 0] >= 0:
                out.append((row, col, tuple(int(v) for v in table[row, col])))
    return tuple(out)


@lru_cache(maxsize=None)
def row_edges(bg, zc):
    """Per row: edge numbers, columns and shifts V mod Zc."""
    ils = set_index(zc)
    rows = [([], [], []) for _ in range(ROWS[bg])]
    for number, (row, col, values) in enumerate(edges(bg)):
        rows[row][0].append(number)
        rows[row][1].append(col)
        rows[row][2].append(values[ils] % zc)
    return tuple((np.array(a), np.array(b), np.array(c)) for a, b, c in rows)


@lru_cache(maxsize=None)
def row_index(bg, zc):
    """Per row: variable index of every edge and check lane, shape (degree, Zc)."""
    lanes = np.arange(zc)
    out = []
    for _, cols, shifts in row_edges(bg, zc):
        out.append(cols[:, None] * zc + (lanes[None, :] + shifts[:, None]) % zc)
    return tuple(out)


def syndrome(bits, bg, zc):
    """Parity of every check row for a full codeword (68 Zc or 52 Zc bits), shape (rows, Zc)."""
    bits = np.asarray(bits, dtype=np.uint8)
    return np.stack([np.bitwise_xor.reduce(bits[..., index], axis=-2) for index in row_index(bg, zc)], axis=-2)
