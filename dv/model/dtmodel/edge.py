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


def tree_stages(nedge):
    """TL: adder tree stages over NEDGE terms."""
    return -(-int(np.ceil(np.log2(nedge))) // 2)
