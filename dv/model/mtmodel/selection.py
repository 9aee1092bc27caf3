"""Fixed-width selection payloads: best-choice, super-trigger-cell and repeater."""

import numpy as np

from .constants import CELLS
from .datapath import energy_codes

ADDRESS_BITS = 6
CODE_BITS = 7
PAIR_BITS = ADDRESS_BITS + CODE_BITS
SUPER_CELLS = 12
SUPER_CODE_BITS = 8
SUPER_FIELD_BITS = 10
SUPER_CELL_WIDTH = SUPER_CELLS * SUPER_FIELD_BITS
REPEATER_WIDTH = CELLS * CODE_BITS


def super_cell_members():
    """[12, 4] cell indices of each group, in position order 2 dr + dc."""
    members = np.zeros((SUPER_CELLS, 4), dtype=np.int64)
    for group in range(SUPER_CELLS):
        plane = group // 4
        row = 2 * ((group % 4) // 2)
        column = 2 * (group % 2)
        for dr in range(2):
            for dc in range(2):
                members[group, 2 * dr + dc] = 16 * plane + 4 * (row + dr) + column + dc
    return members


SUPER_CELL_MEMBERS = super_cell_members()


def best_choice_ranks(energies, count):
    """Addresses of the top count cells per row, by descending energy, ties to the lower address."""
    energies = np.asarray(energies, dtype=np.int64)
    # A stable sort on the negated energy keeps equal energies in address order
    order = np.argsort(-energies, axis=-1, kind="stable")
    return order[..., :count]


def best_choice_payload(energies, count):
    """Payload of one crossing: pair r at 13 r, address in the low 6 bits, then the code."""
    energies = np.asarray(energies, dtype=np.int64)
    addresses = best_choice_ranks(energies, count)
    codes = energy_codes(energies[addresses])
    payload = 0
    for rank, (address, code) in enumerate(zip(addresses.tolist(), codes.tolist())):
        payload |= (address | (code << ADDRESS_BITS)) << (PAIR_BITS * rank)
    return payload


def super_cell_fields(energies):
    """Per row: [12] sum codes (8-bit) and [12] positions of the largest cell."""
    energies = np.asarray(energies, dtype=np.int64)
    grouped = energies[..., SUPER_CELL_MEMBERS]
    sums = grouped.sum(axis=-1)
    # argmax returns the first of equal maxima, the lower position
    positions = grouped.argmax(axis=-1)
    return energy_codes(sums, exponent_bits=5), positions


def super_cell_payload(energies):
    codes, positions = super_cell_fields(energies)
    payload = 0
    for group, (code, position) in enumerate(zip(codes.tolist(), positions.tolist())):
        payload |= (code | (position << SUPER_CODE_BITS)) << (SUPER_FIELD_BITS * group)
    return payload


def repeater_payload(codes):
    payload = 0
    for cell, code in enumerate(np.asarray(codes).tolist()):
        payload |= int(code) << (CODE_BITS * cell)
    return payload
