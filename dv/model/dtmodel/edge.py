# ============================================================================
# edge.py : band-edge bins and clock-tone products
# ============================================================================
import numpy as np

from .fixed import sat
from .pack import unpack_cpx

BIN_WIDTH  = 16
TONE_WIDTH = 20


def unpack_edges(hex_words, nedge):
    """Edge bus words to (n, 2 pols, 2 edges, NEDGE) complex integers."""
    real, imag = unpack_cpx(hex_words, BIN_WIDTH, 4 * nedge)
    return (real + 1j * imag).reshape(-1, 2, 2, nedge)


def tone_products(edges):
    """S(j) per block: (n, NEDGE) complex integers, exact then rounded."""
    upper_real = edges[:, :, 0].real.astype(np.int64)
    upper_imag = edges[:, :, 0].imag.astype(np.int64)
    lower_real = edges[:, :, 1].real.astype(np.int64)
    lower_imag = edges[:, :, 1].imag.astype(np.int64)
    z_real = (upper_real * lower_real + upper_imag * lower_imag).sum(axis=1)
    z_imag = (upper_imag * lower_real - upper_real * lower_imag).sum(axis=1)
    s_real = sat((z_real + (1 << 5)) >> 6, TONE_WIDTH)
    s_imag = sat((z_imag + (1 << 5)) >> 6, TONE_WIDTH)
    return s_real, s_imag


def tone_matrix(edges):
    """W(a,b,j) per block: (n, 4, NEDGE) real and imaginary parts, entry 2a + b
    of upper bin of polarization a times the conjugate lower bin of b."""
    upper_real = edges[:, :, 0].real.astype(np.int64)
    upper_imag = edges[:, :, 0].imag.astype(np.int64)
    lower_real = edges[:, :, 1].real.astype(np.int64)
    lower_imag = edges[:, :, 1].imag.astype(np.int64)
    w_real, w_imag = [], []
    for a in range(2):
        for b in range(2):
            z_real = upper_real[:, a] * lower_real[:, b] + upper_imag[:, a] * lower_imag[:, b]
            z_imag = upper_imag[:, a] * lower_real[:, b] - upper_real[:, a] * lower_imag[:, b]
            w_real.append(sat((z_real + (1 << 5)) >> 6, TONE_WIDTH))
            w_imag.append(sat((z_imag + (1 << 5)) >> 6, TONE_WIDTH))
    return np.stack(w_real, axis=1), np.stack(w_imag, axis=1)


def tree_stages(nedge):
    """TL: adder tree stages over NEDGE terms."""
    return -(-int(np.ceil(np.log2(nedge))) // 2)
