# ----------------------------------------------------------------------------
# basis.py : host basis, matrix and phase scale for the estimator
# ----------------------------------------------------------------------------

import math

import numpy as np

from .phase import FD_FRAC, _stirling2

N_BASIS = 8
BASIS_ONE = 1 << 17
ENTRY_MAX = (1 << 17) - 1


# ============================================================================
# Orthonormal basis
# ============================================================================

def orthonormal_basis(samples):
    """Unit-norm basis over S samples and its polynomial in n, column k of degree k.

    Returns q (S, 8) and poly (8, 8) with q[n, k] = sum_m poly[m, k] n^m.
    """
    if samples > 1:
        scale, offset = 2.0 / (samples - 1), -1.0
    else:
        scale, offset = 0.0, 0.0
    x = scale * np.arange(samples) + offset
    vander = np.vander(x, N_BASIS, increasing=True)
    q, r = np.linalg.qr(vander)
    signs = np.sign(np.diag(r))
    signs[signs == 0] = 1.0
    q = q * signs
    inverse = np.linalg.solve(r, np.eye(N_BASIS)) * signs

    # powers of x to powers of n
    poly = np.zeros((N_BASIS, N_BASIS))
    for i in range(N_BASIS):
        for m in range(i + 1):
            poly[m] += inverse[i] * math.comb(i, m) * scale ** m * offset ** (i - m)
    return q, poly


def quantize(q):
    return np.clip(np.rint(q * BASIS_ONE), -ENTRY_MAX, ENTRY_MAX).astype(np.int64)


# ============================================================================
# Matrix M and row shifts
# ============================================================================

def matrix_rows(poly, log2n):
    """Rows t_j of E = M s as reals, before the row shift.

    With e(n) the running sum of r(m) over m < n, the j-th forward difference
    at 0 of the running sum of q_k is the (j-1)-th difference of q_k, taken
    exactly from its polynomial, because differencing the sampled basis loses
    every digit above the fourth order.
    """
    size = 1 << log2n
    rows = np.zeros((9, N_BASIS))
    for j in range(1, 9):
        order = j - 1
        weights = np.array([math.factorial(order) * _stirling2(m, order)
                            for m in range(N_BASIS)], dtype=np.float64)
        difference = weights @ poly
        rows[j] = difference * float(size) ** j * 2.0 ** (FD_FRAC[j] - 16)
    rows[:, 0] = 0.0
    return rows


def quantize_matrix(rows):
    matrix = [[0] * N_BASIS for _ in range(9)]
    shifts = [0] * 9
    for j in range(9):
        peak = float(np.abs(rows[j, 1:]).max())
        shift = 0
        if peak > 0:
            shift = max(-32, min(31, math.floor(math.log2(ENTRY_MAX / peak))))
        shifts[j] = shift
        for k in range(1, N_BASIS):
            value = int(round(rows[j, k] * 2.0 ** shift))
            matrix[j][k] = max(-ENTRY_MAX, min(ENTRY_MAX, value))
    return matrix, shifts


def basis_tables(samples, log2n):
    """Basis values (S, 8), matrix M (9 x 8, column 0 unused) and shifts SH_j."""
    q, poly = orthonormal_basis(samples)
    matrix, shifts = quantize_matrix(matrix_rows(poly, log2n))
    return quantize(q), matrix, shifts


def phase_scale(delay_samples):
    """PHASE_SCALE (1.0 = 2^16) for a delay line of that many sample periods."""
    return int(round(2 ** 16 / delay_samples))
