# ============================================================================
# fixed.py : packing of cplx16_t, ufloat_t and block_tag_t
# ============================================================================

def pack_cplx16(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def unpack_cplx16(word):
    word = int(word)
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return (re - 0x10000 if re & 0x8000 else re,
            im - 0x10000 if im & 0x8000 else im)


def unpack_ufloat(word):
    word = int(word)
    mant = word & 0xFFFF
    exp = (word >> 16) & 0xFF
    return mant, exp - 0x100 if exp & 0x80 else exp


# ----------------------------------------------------------------------------
# block_tag_t fields, least significant first
# ----------------------------------------------------------------------------
BLOCK_FIELDS = (
    ("prb_count",  9),
    ("modulation", 4),
    ("erasure",    1),
    ("final_pass", 1),
    ("pass",       2),
    ("layer",      4),
    ("symbol",     4),
    ("tag",        8),
)


def unpack_block_tag(word):
    fields = {}
    for name, width in BLOCK_FIELDS:
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields
