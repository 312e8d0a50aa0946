"""LDPC encoding"""
import numpy as np

from .graph import COLUMNS, ROWS, SYSTEMATIC, row_edges


def _rotate(column, shift):
    # Check lane i of a block with shift V sees variable (i + V) mod Zc.
    return np.roll(column, -shift, axis=-1)


def _unrotate(column, shift):
    return np.roll(column, shift, axis=-1)


def encode(bits, bg, zc):
    """Full codeword of 68 Zc (BG1) or 52 Zc (BG2) bits from K systematic bits, fillers as zero.

    Leading axes of bits are a batch of code blocks.
    """
    systematic = SYSTEMATIC[bg]
    bits = np.asarray(bits, dtype=np.uint8)
    batch = bits.shape[:-1]
    columns = np.zeros((COLUMNS[bg],) + batch + (zc,), dtype=np.uint8)
    columns[:systematic] = np.moveaxis(bits.reshape(batch + (systematic, zc)), -2, 0)
    rows = row_edges(bg, zc)
    core = range(systematic, systematic + 4)

    # Sum the systematic part of rows 0 to 3
    partial = []
    for row in range(4):
        _, cols, shifts = rows[row]
        acc = np.zeros(batch + (zc,), dtype=np.uint8)
        for col, shift in zip(cols, shifts):
            if col < systematic:
                acc ^= _rotate(columns[col], shift)
        partial.append(acc)

    # Solve the first core parity column from the sum of rows 0 to 3
    # Columns 1 to 3 of the core appear twice with equal shifts and cancel, and so do two of the three
    # entries of core column 0, which leaves one rotation of it.
    total = partial[0] ^ partial[1] ^ partial[2] ^ partial[3]
    first_shifts = {}
    for row in range(4):
        _, cols, shifts = rows[row]
        for col, shift in zip(cols, shifts):
            if col == systematic:
                first_shifts[shift] = first_shifts.get(shift, 0) ^ 1
    odd = [shift for shift, count in first_shifts.items() if count]
    if len(odd) != 1:
        raise ValueError("core parity structure not double diagonal")
    columns[systematic] = _unrotate(total, odd[0])
    known = {systematic}

    # Peel the remaining core columns one row at a time
    while len(known) < 4:
        progress = False
        for row in range(4):
            _, cols, shifts = rows[row]
            unknown = [(col, shift) for col, shift in zip(cols, shifts) if col in core and col not in known]
            if len(unknown) != 1:
                continue
            acc = partial[row].copy()
            for col, shift in zip(cols, shifts):
                if col in known:
                    acc ^= _rotate(columns[col], shift)
            col, shift = unknown[0]
            columns[col] = _unrotate(acc, shift)
            known.add(col)
            progress = True
        if not progress:
            raise ValueError("core parity not solvable")

    # Form the extension parity of rows 4 and up
    for row in range(4, ROWS[bg]):
        _, cols, shifts = rows[row]
        acc = np.zeros(batch + (zc,), dtype=np.uint8)
        for col, shift in zip(cols, shifts):
            if col < systematic + 4:
                acc ^= _rotate(columns[col], shift)
            elif col != systematic + row or shift != 0:
                raise ValueError("extension parity not an identity")
        columns[systematic + row] = acc
    return np.moveaxis(columns, 0, -2).reshape(batch + (-1,))
