#!/usr/bin/env python3
"""Quasi-cyclic CSS codes on an l x m grid of lanes."""

import argparse
import sys

import numpy as np


# GF(2) linear algebra
def gf2_rank(matrix):
    work = np.array(matrix, dtype=np.uint8) & 1
    rows, cols = work.shape
    rank = 0
    for col in range(cols):
        pivot = None
        for row in range(rank, rows):
            if work[row, col]:
                pivot = row
                break
        if pivot is None:
            continue
        work[[rank, pivot]] = work[[pivot, rank]]
        for row in range(rows):
            if row != rank and work[row, col]:
                work[row] ^= work[rank]
        rank += 1
        if rank == rows:
            break
    return rank


def gf2_nullspace(matrix):
    work = np.array(matrix, dtype=np.uint8) & 1
    rows, cols = work.shape
    pivots = []
    rank = 0
    for col in range(cols):
        pivot = None
        for row in range(rank, rows):
            if work[row, col]:
                pivot = row
                break
        if pivot is None:
            continue
        work[[rank, pivot]] = work[[pivot, rank]]
        for row in range(rows):
            if row != rank and work[row, col]:
                work[row] ^= work[rank]
        pivots.append(col)
        rank += 1
    free = [col for col in range(cols) if col not in pivots]
    basis = []
    for free_col in free:
        vector = np.zeros(cols, dtype=np.uint8)
        vector[free_col] = 1
        for row, pivot_col in enumerate(pivots):
            vector[pivot_col] = work[row, free_col]
        basis.append(vector)
    return np.array(basis, dtype=np.uint8).reshape(len(basis), cols)


def logical_operators(h_same, h_other):
    """Operators in ker(h_other) that are independent of the rows of h_same."""
    kernel = gf2_nullspace(h_other)
    chosen = []
    current = np.array(h_same, dtype=np.uint8)
    rank = gf2_rank(current)
    for vector in kernel:
        trial = np.vstack([current, vector])
        trial_rank = gf2_rank(trial)
        if trial_rank > rank:
            chosen.append(vector)
            current = trial
            rank = trial_rank
    return np.array(chosen, dtype=np.uint8).reshape(len(chosen), h_same.shape[1])


# Lane permutations
def shift_matrix(l, m, a, b):
    """Matrix with a 1 at (c, pi(c)), pi(c) = ((c1 + a) mod l) * m + ((c2 + b) mod m)."""
    size = l * m
    matrix = np.zeros((size, size), dtype=np.uint8)
    for c in range(size):
        c1, c2 = divmod(c, m)
        matrix[c, ((c1 + a) % l) * m + (c2 + b) % m] = 1
    return matrix


def polynomial(l, m, terms):
    size = l * m
    matrix = np.zeros((size, size), dtype=np.uint8)
    for a, b in terms:
        matrix ^= shift_matrix(l, m, a, b)
    return matrix


def transpose_terms(l, m, terms):
    return [((-a) % l, (-b) % m) for a, b in terms]


class QcCode:
    """CSS code with H_X = [A | B] and H_Z = [B^T | A^T] built from monomial terms."""

    def __init__(self, name, l, m, a_terms, b_terms, distance=None):
        self.name = name
        self.l = l
        self.m = m
        self.lanes = l * m
        self.a_terms = list(a_terms)
        self.b_terms = list(b_terms)
        self.distance = distance
        a_matrix = polynomial(l, m, self.a_terms)
        b_matrix = polynomial(l, m, self.b_terms)
        self.h_x = np.hstack([a_matrix, b_matrix])
        self.h_z = np.hstack([b_matrix.T, a_matrix.T])
        self.n = 2 * self.lanes
        self.k = self.n - gf2_rank(self.h_x) - gf2_rank(self.h_z)
        self.logical_x = logical_operators(self.h_x, self.h_z)
        self.logical_z = logical_operators(self.h_z, self.h_x)

    # Terms of each basis, block column 0 then 1
    def basis_terms(self, basis):
        if basis == 0:
            return [self.a_terms, self.b_terms]
        return [transpose_terms(self.l, self.m, self.b_terms),
                transpose_terms(self.l, self.m, self.a_terms)]

    def check_matrix(self, basis):
        return self.h_x if basis == 0 else self.h_z

    def observables(self, basis):
        """Logical operators flipped by the faults that the checks of this basis detect."""
        return self.logical_x if basis == 0 else self.logical_z

    def verify(self):
        problems = []
        if np.any((self.h_x.astype(int) @ self.h_z.T.astype(int)) % 2):
            problems.append("H_X H_Z^T is not zero")
        if np.any((self.h_z.astype(int) @ self.logical_x.T.astype(int)) % 2):
            problems.append("an X logical does not commute with H_Z")
        if np.any((self.h_x.astype(int) @ self.logical_z.T.astype(int)) % 2):
            problems.append("a Z logical does not commute with H_X")
        if len(self.logical_x) != self.k or len(self.logical_z) != self.k:
            problems.append("logical count differs from k")
        pairing = (self.logical_x.astype(int) @ self.logical_z.T.astype(int)) % 2
        if gf2_rank(pairing) != self.k:
            problems.append("logical X and Z operators do not pair")
        return problems


def bb72():
    return QcCode("bb72", 6, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)], 6)


def bb108():
    return QcCode("bb108", 9, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)], 10)


def hgp98():
    """[[98,18,4]] hypergraph product of the 7 x 7 circulant of 1 + x + x^3 with itself."""
    return QcCode("hgp98", 7, 7, [(0, 0), (1, 0), (3, 0)],
                  [(0, 0), (0, 6), (0, 4)], 4)


CODES = {"bb72": bb72, "bb108": bb108, "hgp": hgp98}


def main():
    parser = argparse.ArgumentParser(description="Build and check the codes")
    parser.add_argument("codes", nargs="*", default=sorted(CODES))
    args = parser.parse_args()
    failed = 0
    for name in args.codes:
        code = CODES[name]()
        problems = code.verify()
        state = "ok" if not problems else "FAIL " + "; ".join(problems)
        print(f"{name}: [[{code.n},{code.k}]] l={code.l} m={code.m} lanes={code.lanes} {state}")
        failed += bool(problems)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
