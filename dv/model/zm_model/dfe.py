# ============================================================================
# dfe.py : bit-true gains, job figures and equalizers of all passes
# ============================================================================

import math
from functools import lru_cache

import numpy as np

from . import common

SATURATED = (0xFFFF, 127)
ZERO = (0, 0)


# ----------------------------------------------------------------------------
# Scalar helpers
# ----------------------------------------------------------------------------
def rnd(value, shift):
    """value 2^-shift, rounded half up for a positive shift and exact otherwise."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def ufl(value, fraction):
    if value == 0:
        return ZERO
    top = value.bit_length() - 1
    mant = rnd(value, top - 15)
    if mant == 1 << 16:
        return 0x8000, top + 1 - fraction
    return mant, top - fraction


def recip(value):
    mant, exp, _ = common.recip(*value)
    return mant, exp


def fmul(a, b):
    if a[0] == 0 or b[0] == 0:
        return ZERO
    product = a[0] * b[0]
    if product >= 1 << 31:
        mant, exp = rnd(product, 16), a[1] + b[1] + 1
    else:
        mant, exp = rnd(product, 15), a[1] + b[1]
    if mant == 1 << 16:
        mant, exp = 1 << 15, exp + 1
    if exp > 127:
        return SATURATED
    if exp < -128:
        return ZERO
    return mant, exp


def fix(value, fraction):
    return min(rnd(value[0], -(value[1] - 15 + fraction)), 32767)


KAPPA_SATURATED = 0xFFFF


def kf(value):
    """kappa field (2048 + M) 2^(E - 11) from a ufloat_t with bit 15 of its mantissa set."""
    mant, exp = rnd(value[0], 4), value[1]
    if mant == 1 << 12:
        mant, exp = 1 << 11, exp + 1
    if exp < 0:
        return 0
    if exp > 31:
        return KAPPA_SATURATED
    return exp << 11 | (mant - (1 << 11))


def kappa_value(field):
    return ((1 << 11) + (field & 0x7FF)) * 2.0 ** ((field >> 11) - 11)


def bits(value):
    """Width of the shortest two's-complement field that holds value."""
    folded = -value - 1 if value < 0 else value
    return folded.bit_length() + 1


SAT48 = 1 << 47


def align(value, shift):
    """al(v, h) with sat48, and whether the clamp changed the value."""
    aligned = value << shift if shift >= 0 else rnd(value, -shift)
    clamped = min(max(aligned, -SAT48), SAT48 - 1)
    return clamped, clamped != aligned


def floor_scale(mant, shift):
    return mant << shift if shift >= 0 else mant >> -shift


@lru_cache(maxsize=None)
def log_table():
    return tuple(math.floor(256 * math.log2(1 + (2 * i + 1) / 128) + 0.5) for i in range(64))


# ----------------------------------------------------------------------------
# Rows and jobs
# ----------------------------------------------------------------------------
def row_figures(diag):
    """Gain kr, weight wr, d and vnu of one result row from X_pp."""
    xq = min(floor_scale(diag[0], diag[1] + 16), 1 << 31)
    d = (1 << 31) - xq
    du = ufl(d, 31)
    kr = recip(du)
    rx = recip(diag)
    nu = fmul(diag, kr)
    wr = fmul(du, rx)
    vnu = min(floor_scale(nu[0], nu[1] + 25), (1 << 54) - 1)
    return {"kr": kr, "wr": wr, "d": d, "vnu": vnu}


def job_statistics(desc, inverses, num_layer):
    """Per-granule scalars and the weight_stats figures of one job."""
    layers = max(1, min(desc.num_layers, num_layer))
    count = len(inverses)
    rows = [[row_figures(result["diag"][p]) for p in range(layers)] for result in inverses]
    rk = recip(ufl(count, 0))
    kappa = [0] * num_layer
    gamma = [0] * num_layer
    sinr = [0] * num_layer
    job_gain = []
    job_weight = []
    job_gamma = []
    for p in range(layers):
        gsum = sum(row[p]["d"] for row in rows)
        nsum = sum(row[p]["vnu"] for row in rows)
        gm = fmul(ufl(gsum, 31), rk)
        nm = fmul(ufl(nsum, 40), rk)
        kj = recip(gm)
        wj = recip(nm)
        gj = fmul(kj, gm)
        kappa[p] = kf(kj)
        gamma[p] = fix(gj, 14)
        value = 256 * wj[1] + log_table()[wj[0] >> 9 & 0x3F]
        sinr[p] = max(-32768, min(32767, value))
        job_gain.append(kj)
        job_weight.append(wj)
        job_gamma.append(gj)

    if desc.waveform:
        gains = [job_gain] * count
        weights = [job_weight] * count
    else:
        gains = [[row[p]["kr"] for p in range(layers)] for row in rows]
        weights = [[row[p]["wr"] for p in range(layers)] for row in rows]
    return {
        "layers": layers,
        "gains": gains,
        "weights": weights,
        "kappa": kappa,
        "gamma": gamma,
        "sinr_log2": sinr,
        "gj": job_gamma,
        "singular_count": min(sum(result["singular_count"] for result in inverses), 0xFFFF),
        "residual_count": min(sum(result["ill_conditioned"] for result in inverses), 0xFFFF),
    }


# ----------------------------------------------------------------------------
# Equalizer
# ----------------------------------------------------------------------------
def width(value):
    """bits() of every element: shortest two's-complement width."""
    folded = np.where(value < 0, -value - 1, value)
    length = np.ones(folded.shape, dtype=np.int64)
    for bit in range(40):
        length += folded >= (1 << bit)
    return length


def rnd_array(value, shift):
    shift = np.asarray(shift, dtype=np.int64)
    down = np.clip(shift, 0, 62)
    up = np.clip(-shift, 0, 31)
    half = np.where(down > 0, np.int64(1) << np.maximum(down - 1, 0), 0)
    return np.where(shift > 0, (value + half) >> down, value << up)


def sat16(value):
    return np.clip(value, -32768, 32767)


def operands(result, size):
    x_re = np.zeros((size, size), dtype=np.int64)
    x_im = np.zeros((size, size), dtype=np.int64)
    for p in range(size):
        for q in range(p, size):
            x_re[p, q], x_im[p, q] = result["x"][p][q]
            x_re[q, p], x_im[q, p] = result["x"][p][q][0], -result["x"][p][q][1]
    return x_re, x_im, np.array(result["row_exp"][:size], dtype=np.int64)


def equalize_granule(result, layers, m_re, m_im, exp_mf, gains):
    """Q4.12 samples of the REs of one granule, shape (RE, layers)."""
    size = m_re.shape[1]
    x_re, x_im, e = operands(result, size)
    emax = int(e[:layers].max())
    shift = (emax - e + 5)[None, None, :]
    active = (np.arange(size) < layers)[None, None, :]

    # products and exact sums
    p_re = x_re[None] * m_re[:, None, :] - x_im[None] * m_im[:, None, :]
    p_im = x_re[None] * m_im[:, None, :] + x_im[None] * m_re[:, None, :]
    sum_re = np.where(active, rnd_array(p_re, shift), 0).sum(axis=2)[:, :layers]
    sum_im = np.where(active, rnd_array(p_im, shift), 0).sum(axis=2)[:, :layers]

    # renormalize to 16 bits
    z = np.maximum(0, np.maximum(width(sum_re), width(sum_im)) - 16)
    r_re = sat16(rnd_array(sum_re, z))
    r_im = sat16(rnd_array(sum_im, z))

    # gain into Q4.12
    kappa_m = np.array([gain[0] for gain in gains], dtype=np.int64)[None, :]
    kappa_e = np.array([gain[1] for gain in gains], dtype=np.int64)[None, :]
    sh = z + emax + e[None, :layers] + exp_mf[:, None] + kappa_e - 28
    sh = np.maximum(sh, -62)
    s_re = sat16(rnd_array(r_re * kappa_m, -np.minimum(sh, 31)))
    s_im = sat16(rnd_array(r_im * kappa_m, -np.minimum(sh, 31)))
    return s_re, s_im


def equalize(desc, inverses, statistics, m_re, m_im, exp_mf):
    """Samples and demapper weights of one command, shape (N, layers)."""
    layers = statistics["layers"]
    count = m_re.shape[0]
    granule = 12 if desc.granule == 12 else 4
    s_re = np.zeros((count, layers), dtype=np.int64)
    s_im = np.zeros_like(s_re)
    w_mant = np.zeros_like(s_re)
    w_exp = np.zeros_like(s_re)
    for index, result in enumerate(inverses):
        rows = slice(index * granule, (index + 1) * granule)
        s_re[rows], s_im[rows] = equalize_granule(result, layers, m_re[rows], m_im[rows],
                                                  exp_mf[rows], statistics["gains"][index])
        w_mant[rows] = [weight[0] for weight in statistics["weights"][index]]
        w_exp[rows] = [weight[1] for weight in statistics["weights"][index]]
    return {"re": s_re, "im": s_im, "weight_mant": w_mant, "weight_exp": w_exp}


# ----------------------------------------------------------------------------
# Layer scales of a feedback pass
# ----------------------------------------------------------------------------
SCALE_ONE = 0x8000


def layer_scale(delta):
    """s_p as unsigned Q1.15 from the Delta record (m, e) of the previous pass.

    zm_sched specification, section 8.2. Delta of 1.0 or more gives 16'h8000.
    """
    if delta[1] >= 0:
        return SCALE_ONE
    root = common.rsqrt(*delta)
    return fix(fmul(delta, root[:2]), 15)


def layer_scales(deltas, layers, num_layer):
    """s_p of every lane, 16'h8000 at and above the job's layer count."""
    return [layer_scale(deltas[p]) if p < layers else SCALE_ONE for p in range(num_layer)]


# ----------------------------------------------------------------------------
# Feedback rows and jobs
# ----------------------------------------------------------------------------
def scale_figures(scale):
    """su = s_p, dl = Delta_p = s_p^2 and rdl = 1 / Delta_p of one layer scale."""
    su = ufl(scale, 15)
    dl = ufl(scale * scale, 30)
    return {"su": su, "dl": dl, "rdl": recip(dl)}


def gap_sums(request, result, scales, layers):
    """V_p of every layer below the job's layer count, in units of 2^-32.

    Returns the sums and, per layer, whether one of its terms was clamped.
    zm_dfe specification, section 8.4.
    """
    sums = [0] * layers
    clamped = [False] * layers
    row_exp = result["row_exp"]
    for p in range(layers):
        for q in range(p, layers):
            x_re, x_im = result["x"][p][q]
            g_re, g_im = request["gram"][p][q]
            if p == q:
                g_im = 0
            product = x_re * g_re + x_im * g_im
            zc = max(0, bits(product) - 16)
            mant = min(max(rnd(product, zc), -32768), 32767)
            shift = zc + row_exp[p] + row_exp[q] + request["gram_exp"] - 13
            term, cut = align(mant * scales[q], shift)
            sums[p] += term
            clamped[p] |= cut
            if q > p:
                term, cut = align(mant * scales[p], shift)
                sums[q] += term
                clamped[q] |= cut
    return sums, clamped


def gap_figures(total, clamped, scale, d):
    """gz and gq of one row, falling back to 1 - X_pp when V_p is not usable."""
    if total > 0 and not clamped:
        gz = fmul(ufl(total, 32), ufl(scale, 15))
        return gz, min(floor_scale(gz[0], gz[1] + 16), 1 << 31)
    return ufl(d, 31), d


def feedback_row_figures(diag, scale, gap=None):
    """Figures of section 8.4 of one feedback row, gap = (gz, gq) or 1 - X_pp without it.

    cr = s_p / gap_p, vr = gap_p / (Delta_p X_pp) and ven = Delta_p X_pp / gap_p in Q14.40.
    """
    figures = row_figures(diag)
    figures.update(scale_figures(scale))
    gz, gq = gap if gap is not None else (ufl(figures["d"], 31), figures["d"])
    kr = recip(gz)
    wr = fmul(gz, recip(diag))
    en = fmul(fmul(diag, figures["dl"]), kr)
    figures.update({
        "gz": gz, "gq": gq, "kr": kr, "wr": wr, "en": en,
        "ven": min(floor_scale(en[0], en[1] + 25), (1 << 54) - 1),
        "cr": fmul(kr, figures["su"]),
        "vr": fmul(wr, figures["rdl"]),
    })
    return figures


def sinr_field(weight):
    value = 256 * weight[1] + log_table()[weight[0] >> 9 & 0x3F]
    return max(-32768, min(32767, value))


def feedback_rows(request, result, scales, layers):
    """Figures of the rows below the layer count of one feedback result."""
    sums, clamped = gap_sums(request, result, scales, layers)
    rows = []
    for p in range(layers):
        d = row_figures(result["diag"][p])["d"]
        gap = gap_figures(sums[p], clamped[p], scales[p], d)
        rows.append(feedback_row_figures(result["diag"][p], scales[p], gap))
    return rows


def feedback_statistics(desc, inverses, requests, scales, num_layer):
    """Scalars and fb_weight_stats figures of one job in one feedback pass.

    inverses are the job's zm_inv results in granule order, requests the
    matching inverter requests, whose Gram is that of the G bank, and scales
    the pass's s_p per lane. The result has the keys of job_statistics, with
    gains cr or cj and weights vr or vj per granule, sinr_log2 taken from vj,
    and also fallback_count and the job figures kj, gj, cj and vj per layer.
    """
    layers = max(1, min(desc.num_layers, num_layer))
    count = len(inverses)
    rows = [feedback_rows(request, result, scales, layers)
            for request, result in zip(requests, inverses)]
    rk = recip(ufl(count, 0))
    kappa = [0] * num_layer
    gamma = [0] * num_layer
    sinr = [0] * num_layer
    job = {name: [] for name in ("kj", "gj", "cj", "vj")}
    for p in range(layers):
        gsum = sum(row[p]["gq"] for row in rows)
        nsum = sum(row[p]["ven"] for row in rows)
        gm = fmul(ufl(gsum, 31), rk)
        nm = fmul(ufl(nsum, 40), rk)
        kj = recip(gm)
        vj = recip(nm)
        gj = fmul(kj, gm)
        cj = fmul(kj, scale_figures(scales[p])["su"])
        kappa[p] = kf(kj)
        gamma[p] = fix(gj, 14)
        sinr[p] = sinr_field(vj)
        for name, value in (("kj", kj), ("gj", gj), ("cj", cj), ("vj", vj)):
            job[name].append(value)

    if desc.waveform:
        gains = [job["cj"]] * count
        weights = [job["vj"]] * count
    else:
        gains = [[row[p]["cr"] for p in range(layers)] for row in rows]
        weights = [[row[p]["vr"] for p in range(layers)] for row in rows]
    statistics = {
        "layers": layers,
        "gains": gains,
        "weights": weights,
        "kappa": kappa,
        "gamma": gamma,
        "sinr_log2": sinr,
        "singular_count": min(sum(result["singular_count"] for result in inverses), 0xFFFF),
        "residual_count": min(sum(result["ill_conditioned"] for result in inverses), 0xFFFF),
        "fallback_count": min(sum(result.get("fallback", 0) for result in inverses), 0xFFFF),
    }
    statistics.update(job)
    return statistics


# ----------------------------------------------------------------------------
# Feedback equalizer
# ----------------------------------------------------------------------------
def gram_operands(request, size):
    """Hermitian operand of G from the upper triangle of an inverter request."""
    g_re = np.zeros((size, size), dtype=np.int64)
    g_im = np.zeros((size, size), dtype=np.int64)
    for p in range(size):
        for q in range(p, size):
            entry = request["gram"][p][q]
            imag = 0 if p == q else entry[1]
            g_re[p, q], g_im[p, q] = entry[0], imag
            g_re[q, p], g_im[q, p] = entry[0], -imag
    return g_re, g_im


def complex_width(re, im, active):
    """Largest bits() of both parts over the active lanes, per RE."""
    return np.where(active, np.maximum(width(re), width(im)), 1).max(axis=1)


def feedback_residual(request, layers, m_re, m_im, exp_mf, b_re, b_im, scales):
    """First product G S_bar, residual and layer scale of the REs of one granule.

    Arrays are (RE, lane). Returns y_re, y_im and the exponent ec + zy per RE,
    so that y_q 2^(ec + zy - 15) is s_q r_q, and the intermediate values.
    """
    size = m_re.shape[1]
    g_re, g_im = gram_operands(request, size)
    active = (np.arange(size) < layers)[None, :]
    b_re = np.where(active, b_re, 0)
    b_im = np.where(active, b_im, 0)
    m_re = np.where(active, m_re, 0)
    m_im = np.where(active, m_im, 0)

    # G S_bar
    q_re = g_re[None] * b_re[:, None, :] - g_im[None] * b_im[:, None, :]
    q_im = g_re[None] * b_im[:, None, :] + g_im[None] * b_re[:, None, :]
    u_re = rnd_array(q_re, 5).sum(axis=2)
    u_im = rnd_array(q_im, 5).sum(axis=2)
    zu = np.maximum(0, complex_width(u_re, u_im, active) - 16)
    v_re = sat16(rnd_array(u_re, zu[:, None]))
    v_im = sat16(rnd_array(u_im, zu[:, None]))

    # residual
    em = np.asarray(exp_mf, dtype=np.int64) - 15
    ev = request["gram_exp"] - 22 + zu
    ec = np.maximum(em, ev) + 1
    sm = (ec - em)[:, None]
    sv = (ec - ev)[:, None]
    r_re = np.where(active, sat16(rnd_array(m_re, sm) - rnd_array(v_re, sv)), 0)
    r_im = np.where(active, sat16(rnd_array(m_im, sm) - rnd_array(v_im, sv)), 0)

    # layer scale
    s = np.array(scales[:size], dtype=np.int64)[None, :]
    zy = np.maximum(0, complex_width(s * r_re, s * r_im, active) - 16)
    y_re = np.where(active, sat16(rnd_array(s * r_re, zy[:, None])), 0)
    y_im = np.where(active, sat16(rnd_array(s * r_im, zy[:, None])), 0)
    return {"y_re": y_re, "y_im": y_im, "exp": ec + zy, "v_re": v_re, "v_im": v_im,
            "zu": zu, "ec": ec, "r_re": r_re, "r_im": r_im, "zy": zy}


def feedback_equalize(desc, inverses, requests, statistics, scales, m_re, m_im, exp_mf,
                      b_re, b_im):
    """Samples and demapper weights of one feedback command, shape (N, layers).

    requests are the job's inverter requests (their Gram and gram_exp) and
    inverses their results, both in granule order. b holds the soft means
    S_bar in Q4.12 per RE and lane, m and exp_mf the matched-filter field.
    """
    layers = statistics["layers"]
    count = m_re.shape[0]
    granule = 12 if desc.granule == 12 else 4
    s_re = np.zeros((count, layers), dtype=np.int64)
    s_im = np.zeros_like(s_re)
    w_mant = np.zeros_like(s_re)
    w_exp = np.zeros_like(s_re)
    for index, result in enumerate(inverses):
        rows = slice(index * granule, (index + 1) * granule)
        residual = feedback_residual(requests[index], layers, m_re[rows], m_im[rows],
                                     exp_mf[rows], b_re[rows], b_im[rows], scales)
        c_re, c_im = equalize_granule(result, layers, residual["y_re"], residual["y_im"],
                                      residual["exp"], statistics["gains"][index])
        s_re[rows] = sat16(b_re[rows, :layers] + c_re)
        s_im[rows] = sat16(b_im[rows, :layers] + c_im)
        w_mant[rows] = [weight[0] for weight in statistics["weights"][index]]
        w_exp[rows] = [weight[1] for weight in statistics["weights"][index]]
    return {"re": s_re, "im": s_im, "weight_mant": w_mant, "weight_exp": w_exp}
