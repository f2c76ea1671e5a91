# ============================================================================
# slot_views.py : packed slot store addresses of the package
# ============================================================================
"""Packed slot store addresses as zm_mf issues them: rows {buffer, symbol,
subcarrier}, sample beats {row, group} and exponent words {buffer, symbol,
prb}."""

SC_BITS = 12
SYMBOL_BITS = 4
PRB_BITS = 9
GROUP_BITS = 2


def row_address(buffer, symbol, subcarrier):
    return (buffer << (SYMBOL_BITS + SC_BITS)) | (symbol << SC_BITS) | subcarrier


def beat_address(buffer, symbol, subcarrier, group):
    return (row_address(buffer, symbol, subcarrier) << GROUP_BITS) | group


def exp_address(buffer, symbol, prb):
    return (buffer << (SYMBOL_BITS + PRB_BITS)) | (symbol << PRB_BITS) | prb
