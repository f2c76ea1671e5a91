# ============================================================================
# dfe.py : bit-true model of the first-pass equalizer
# ============================================================================
"""Inverter feed, weight store figures, equalizer and blocks of zm_dfe.

Every function follows the zm_dfe specification, sections 2 to 5.
"""

import math

from zm_model.common import recip
from zm_model.dfe import kf

MAX_LAYER = 16
UNIT_COUNT = 819
EQ_SHIFT = 5
WAVE_OFDM = 0
WAVE_DFTS = 1
CLIENT_FIRSTPASS = 1


# ----------------------------------------------------------------------------
# Packing of packed structs, most significant field first
# ----------------------------------------------------------------------------
def pack(fields):
    """fields: (value, width) pairs, most significant first."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(word, widths):
    """Split word into fields of the given widths, most significant first."""
    values = []
    for width in reversed(widths):
        values.append(word & ((1 << width) - 1))
        word >>= width
    return list(reversed(values))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cplx(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def uf(value):
    mant, exp = value
    return ((exp & 0xFF) << 16) | (mant & 0xFFFF)


def uf_unpack(word):
    return word & 0xFFFF, signed(word >> 16, 8)


def cplx_unpack(word):
    return signed(word, 16), signed(word >> 16, 16)


def array(values, width):
    """Packed array [N-1:0]: element N-1 is the most significant."""
    word = 0
    for value in reversed(values):
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


# ----------------------------------------------------------------------------
# Number helpers, section 3
# ----------------------------------------------------------------------------
def rnd(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-32768, min(32767, value))


def bits(value):
    folded = ~value if value < 0 else value
    return folded.bit_length() + 1


def ufl(value, frac):
    if value == 0:
        return 0, 0
    top = value.bit_length() - 1
    mant = rnd(value, top - 15)
    if mant == 1 << 16:
        return 0x8000, top + 1 - frac
    return mant, top - frac


def fmul(a, b):
    if a[0] == 0 or b[0] == 0:
        return 0, 0
    product = a[0] * b[0]
    if product >= 1 << 31:
        mant, exp = rnd(product, 16), a[1] + b[1] + 1
    else:
        mant, exp = rnd(product, 15), a[1] + b[1]
    if mant == 1 << 16:
        mant, exp = 1 << 15, exp + 1
    if exp > 127:
        return 0xFFFF, 127
    if exp < -128:
        return 0, 0
    return mant, exp


def fix(value, frac):
    return min(rnd(value[0], -(value[1] - 15 + frac)), 32767)


def recip_uf(value):
    mant, exp, _ = recip(value[0], value[1])
    return mant, exp


def floor_shift(mant, shift):
    return mant << shift if shift >= 0 else mant >> (-shift)


def log_table():
    return [math.floor(256 * math.log2(1 + (2 * i + 1) / 128) + 0.5) for i in range(64)]


LOG = log_table()


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------
WEIGHT_JOB = ("tag", 8), ("buffer", 1), ("pass", 2), ("waveform", 1), ("num_layers", 5), \
    ("granule", 4), ("prb_start", 9), ("prb_count", 9)

EQ_CMD = ("tag", 8), ("buffer", 1), ("symbol", 4), ("pass", 2), ("final_pass", 1), \
    ("erasure", 1), ("waveform", 1), ("num_layers", 5), ("granule", 4), \
    ("prb_start", 9), ("prb_count", 9)


def pack_weight_job(job):
    return pack([(job[name], width) for name, width in WEIGHT_JOB] +
                [(array(job["layer_scale"], 16), 256)])


def pack_eq_cmd(cmd):
    return pack([(cmd[name], width) for name, width in EQ_CMD] +
                [(array(cmd["modulation"], 4), 64)])


def pack_gram_beat(tag, exp, beat, entries):
    tag_word = pack([(tag.get("error", 0), 1), (tag["num_layers"], 5), (tag["buffer"], 1),
                     (tag["granule"], 10), (tag["job_tag"], 8), (tag["client"], 2)])
    return pack([(tag_word, 27), (exp, 8), (beat, 5), (array(entries, 32), 256)])


def pack_inv_tag(client, job, granule, buffer):
    return pack([(client, 2), (job, 8), (granule, 10), (buffer, 1)])


def pack_inv_req(tag, num_layers, gram_exp, layer_scale, row):
    return pack([(tag, 21), (num_layers, 5), (gram_exp, 8), (uf((0x8000, 0)), 24),
                 (array(layer_scale, 16), 256), (array(row, 32), 512)])


def pack_inv_resp(tag, row, row_exp, diag, singular, ill, residual, x_row):
    return pack([(tag, 21), (row, 4), (row_exp, 8), (uf(diag), 24), (singular, 5), (ill, 1),
                 (uf(residual), 24), (array(x_row, 32), 512)])


def pack_stats(tag, buffer, passes, singular, residual, kappa, gamma, sinr):
    return pack([(tag, 8), (buffer, 1), (passes, 2), (singular, 16), (residual, 16), (0, 16),
                 (array(kappa, 16), 256), (array(gamma, 16), 256), (array(sinr, 16), 256)])


def pack_done(cmd):
    return pack([(cmd["tag"], 8), (cmd["buffer"], 1), (cmd["symbol"], 4), (cmd["pass"], 2)])


def pack_block(cmd, layer):
    modulation = cmd["modulation"][layer]
    return pack([(cmd["tag"], 8), (cmd["symbol"], 4), (layer, 4), (cmd["pass"], 2),
                 (cmd["final_pass"], 1), (cmd["erasure"], 1), (modulation, 4),
                 (cmd["prb_count"], 9)])


def pack_mf_word(exp, layers):
    return pack([(exp, 8), (array([cplx(re, im) for re, im in layers], 32), 512)])


def pack_dft_beat(samples, block):
    return pack([(array([cplx(re, im) for re, im in samples], 32), 128), (1, 1), (block, 33)])


def pack_sym_beat(samples, weight, block):
    return pack([(array([cplx(re, im) for re, im in samples], 32), 128),
                 (array([uf(weight)] * 4, 24), 96), (block, 33)])


def clamp_layers(value, layers):
    return 1 if value == 0 else min(value, layers)


def granule_count(job):
    return job["prb_count"] if job["granule"] == 12 else 3 * job["prb_count"]


def granule_units(job):
    step = 3 if job["granule"] == 12 else 1
    return [3 * job["prb_start"] + step * g for g in range(granule_count(job))]


# ----------------------------------------------------------------------------
# Inverter feed, section 2.3
# ----------------------------------------------------------------------------
def upper_positions(layers):
    return [(p, q) for p in range(layers) for q in range(p, layers)]


def request_rows(layers, tag, exp, entries, layer_scale):
    """entries: {(p, q): (re, im)} of one granule. Returns the packed request rows."""
    inv_tag = pack_inv_tag(CLIENT_FIRSTPASS, tag["job_tag"], tag["granule"], tag["buffer"])
    rows = []
    for p in range(layers):
        row = [0] * MAX_LAYER
        for q in range(p, layers):
            re, im = entries[(p, q)]
            row[q] = cplx(re, 0 if q == p else im)
        rows.append(pack_inv_req(inv_tag, tag["num_layers"], exp, layer_scale, row))
    return rows


# ----------------------------------------------------------------------------
# Row scalars and job figures, sections 4.1 to 4.4
# ----------------------------------------------------------------------------
def row_scalars(diag):
    mant, exp = diag
    xq = min(floor_shift(mant, exp + 16), 1 << 31)
    d = (1 << 31) - xq
    du = ufl(d, 31)
    kr = recip_uf(du)
    rx = recip_uf(diag)
    nu = fmul(diag, kr)
    wr = fmul(du, rx)
    vnu = min(floor_shift(nu[0], nu[1] + 25), (1 << 54) - 1)
    return {"d": d, "kr": kr, "wr": wr, "vnu": vnu}


def job_figures(gsum, nsum, count):
    rk = recip_uf(ufl(count, 0))
    gm = fmul(ufl(gsum, 31), rk)
    nm = fmul(ufl(nsum, 40), rk)
    kj = recip_uf(gm)
    wj = recip_uf(nm)
    gj = fmul(kj, gm)
    sinr = 256 * wj[1] + LOG[(wj[0] >> 9) & 63]
    return {"kj": kj, "wj": wj, "kappa": kf(kj), "gamma": fix(gj, 14),
            "sinr": sinr & 0xFFFF, "gm": gm}


# ----------------------------------------------------------------------------
# Equalizer, section 4.5
# ----------------------------------------------------------------------------
def place(value, shift):
    if shift >= 0:
        return sat16(value << shift)
    return sat16(rnd(value, -shift))


def equalize(layers, num_layers, x, exps, mf, mf_exp, gains):
    """x[(p, q)] for p <= q as (re, im), exps[p], mf[q] as (re, im), gains[p] ufloat."""
    active = clamp_layers(num_layers, layers)
    emax = max(exps[q] for q in range(active))
    out = []
    for p in range(layers):
        total_re = total_im = 0
        for q in range(layers):
            if q >= active:
                continue
            if q >= p:
                a_re, a_im = x[(p, q)]
            else:
                a_re, a_im = x[(q, p)]
                a_im = -a_im
            m_re, m_im = mf[q]
            prod_re = a_re * m_re - a_im * m_im
            prod_im = a_re * m_im + a_im * m_re
            shift = emax - exps[q] + EQ_SHIFT
            total_re += rnd(prod_re, shift)
            total_im += rnd(prod_im, shift)
        width = max(bits(total_re), bits(total_im))
        z = max(0, width - 16)
        r_re, r_im = sat16(rnd(total_re, z)), sat16(rnd(total_im, z))
        gain_m, gain_e = gains[p]
        sh = z + emax + exps[p] + mf_exp + gain_e - 28
        out.append((place(r_re * gain_m, sh), place(r_im * gain_m, sh)))
    return out


# ----------------------------------------------------------------------------
# Whole unit
# ----------------------------------------------------------------------------
class DfeModel:
    """Feed requests, stats, completion records and blocks of one test."""

    def __init__(self, layers):
        self.layers = layers
        self.x_store = {}
        self.scalar_store = {}

    def results(self, job, result_rows):
        """result_rows: per granule, a list of rows p = L-1 .. 0, each a dict with
        row_exp, diag, x_row (list of (re, im)), singular, ill. Returns the stats word."""
        layers = self.layers
        active = clamp_layers(job["num_layers"], layers)
        gsum = [0] * layers
        nsum = [0] * layers
        singular = residual = 0
        units = granule_units(job)
        for unit, rows in zip(units, result_rows):
            scalars = [None] * layers
            exps = [0] * layers
            x = {}
            for row in rows:
                p = row["p"]
                values = row_scalars(row["diag"])
                scalars[p] = (values["kr"], values["wr"])
                gsum[p] += values["d"]
                nsum[p] += values["vnu"]
                exps[p] = row["row_exp"]
                for q in range(p, layers):
                    x[(p, q)] = row["x_row"][q]
            singular = min(singular + rows[-1]["singular"], 0xFFFF)
            residual = min(residual + rows[-1]["ill"], 0xFFFF)
            self.x_store[(job["buffer"], unit)] = (x, exps)
            if job["waveform"] == WAVE_OFDM:
                self.scalar_store[(job["buffer"], unit)] = scalars
        count = len(units)
        kappa = [0] * MAX_LAYER
        gamma = [0] * MAX_LAYER
        sinr = [0] * MAX_LAYER
        job_word = []
        for p in range(layers):
            figures = job_figures(gsum[p], nsum[p], count)
            job_word.append((figures["kj"], figures["wj"]))
            if p < active:
                kappa[p] = figures["kappa"]
                gamma[p] = figures["gamma"]
                sinr[p] = figures["sinr"]
        if job["waveform"] == WAVE_DFTS:
            self.scalar_store[(job["buffer"], 3 * job["prb_start"])] = job_word
        return pack_stats(job["tag"], job["buffer"], job["pass"], singular, residual,
                          kappa, gamma, sinr), gamma[:active]

    def command(self, cmd, mf_mem):
        """Returns (done word, blocks). A block is a dict with its route ('dft' or
        'direct'), the dft_beat_t words sent to zm_dft and the sym_beat_t words of the
        demapper, the latter for a transform that returns its input unchanged. A
        block that is not an erasure also carries its tag, weight and samples."""
        layers = self.layers
        active = clamp_layers(cmd["num_layers"], layers)
        rows = 12 * cmd["prb_count"]
        blocks = []
        if cmd["erasure"]:
            for p in range(active):
                block = pack_block(cmd, p)
                beats = [pack_sym_beat([(0, 0)] * 4, (0, 0), block) for _ in range(rows // 4)]
                blocks.append({"route": "direct", "dft": [], "demap": beats})
            return pack_done(cmd), blocks
        long_granule = cmd["granule"] == 12
        samples = []
        weights = []
        first = 12 * cmd["prb_start"]
        for n in range(rows):
            k = first + n
            unit = 3 * (k // 12) if long_granule else k // 4
            x, exps = self.x_store[(cmd["buffer"], unit)]
            if cmd["waveform"] == WAVE_DFTS:
                scalars = self.scalar_store[(cmd["buffer"], 3 * cmd["prb_start"])]
            else:
                scalars = self.scalar_store[(cmd["buffer"], unit)]
            mf_exp, mf = mf_mem[(cmd["buffer"], cmd["symbol"], k)]
            gains = [scalars[p][0] for p in range(layers)]
            samples.append(equalize(layers, cmd["num_layers"], x, exps, mf, mf_exp, gains))
            weights.append([scalars[p][1] for p in range(layers)])
        dfts = cmd["waveform"] == WAVE_DFTS
        for p in range(active):
            block = pack_block(cmd, p)
            dft_beats = []
            demap_beats = []
            for t in range(rows // 4):
                group = [samples[4 * t + i][p] for i in range(4)]
                weight = weights[0][p] if dfts else weights[4 * t][p]
                if dfts:
                    dft_beats.append(pack_dft_beat(group, block))
                demap_beats.append(pack_sym_beat(group, weight, block))
            blocks.append({"route": "dft" if dfts else "direct", "dft": dft_beats,
                           "demap": demap_beats, "block": block,
                           "weight": weights[0][p],
                           "samples": [samples[n][p] for n in range(rows)]})
        return pack_done(cmd), blocks
