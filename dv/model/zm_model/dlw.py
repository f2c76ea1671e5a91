# ============================================================================
# dlw.py : bit-true downlink weights
# ============================================================================
"""Bit-true model of zm_dlw, sections 2 and 4 of its unit specification.

``prb_weights`` turns one PRB's channel rows and zm_inv result into weight
rows. ``job_beats`` runs a whole job through the zm_gram and zm_inv models
and gives the weight beats and the done record that zm_dlw sends.
"""

import pathlib
from dataclasses import dataclass, field

import numpy as np

from . import common, gram, inv
from .dfe import fmul, rnd, ufl

ZERO = (0, 0)
LANES = 16
ROW_BITS = 32 * LANES

CLIENT_DOWNLINK = 2
WEIGHT_ROW = 0
WEIGHT_JOB = 1

# Register reset values of PIVOT_MIN and RESID_BOUND (2^-8 as ufloat_t)
PIVOT_MIN = 0x0010
RESID_BOUND = (0x8000, -8)


# ----------------------------------------------------------------------------
# Packed fields
# ----------------------------------------------------------------------------
def pack(fields, values):
    """Pack (name, width) fields, most significant first."""
    word = 0
    for name, width in fields:
        value = int(values[name])
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def width_of(fields):
    return sum(width for _, width in fields)


JOB_FIELDS = (
    ("tag",             8),
    ("slot_num",        8),
    ("last_in_slot",    1),
    ("aborted",         1),
    ("inv_mode",        1),
    ("neumann_factors", 3),
    ("prb_start",       9),
    ("prb_count",       9),
    ("num_layers",      5),
    ("alpha",          24),
    ("chan_exp",        8),
    ("layer_power",   256),
    ("chan_addr",      64),
)

DONE_FIELDS = (
    ("tag",            8),
    ("slot_num",       8),
    ("error",          1),
    ("singular_count", 16),
    ("residual_count", 16),
    ("fallback_count", 16),
)

WEIGHT_FIELDS = (
    ("kind",        1),
    ("tag",         8),
    ("slot_num",    8),
    ("prb_start",   9),
    ("prb_count",   9),
    ("num_layers",  5),
    ("aborted",     1),
    ("prb",         9),
    ("antenna",     6),
    ("exponent",    4),
    ("row",       512),
)

INV_FIELDS = (
    ("fallback",         1),
    ("client",           2),
    ("job",              8),
    ("granule",         10),
    ("slot_buf",         1),
    ("row",              4),
    ("row_exp",          8),
    ("diag",            24),
    ("singular_count",   5),
    ("ill_conditioned",  1),
    ("residual",        24),
    ("x_row",          512),
)

# Fields that a weight beat of each kind defines (zm_prec specification, 3.1)
RECORD_FIELDS = ("kind", "tag", "slot_num", "prb_start", "prb_count", "num_layers", "aborted")
ROW_FIELDS = ("kind", "prb", "antenna", "exponent", "row")


@dataclass
class Job:
    """One dlw_job_t record. alpha is (mant, exp), layer_power Q2.14 per layer."""
    tag: int = 0
    slot_num: int = 0
    last_in_slot: int = 1
    aborted: int = 0
    inv_mode: int = 0
    neumann_factors: int = 1
    prb_start: int = 0
    prb_count: int = 1
    num_layers: int = 16
    alpha: tuple = ZERO
    chan_exp: int = 0
    layer_power: list = field(default_factory=lambda: [1 << 14] * LANES)
    chan_addr: int = 0

    def word(self):
        values = dict(self.__dict__)
        values["alpha"] = (self.alpha[1] & 0xFF) << 16 | self.alpha[0]
        values["layer_power"] = sum((power & 0xFFFF) << (16 * lane)
                                    for lane, power in enumerate(self.layer_power))
        return pack(JOB_FIELDS, values)

    @classmethod
    def from_word(cls, word):
        values = unpack(JOB_FIELDS, word)
        alpha = values["alpha"]
        values["alpha"] = (alpha & 0xFFFF, signed(alpha >> 16, 8))
        values["chan_exp"] = signed(values["chan_exp"], 8)
        values["layer_power"] = [values["layer_power"] >> (16 * lane) & 0xFFFF
                                 for lane in range(LANES)]
        return cls(**values)


def active_layers(num_layers, num_layer):
    """Layer count after the limits of section 2.2."""
    return max(1, min(num_layer, num_layers))


# ----------------------------------------------------------------------------
# Rows and inverter results
# ----------------------------------------------------------------------------
def pack_row(re, im):
    word = 0
    for lane in range(len(re)):
        word |= ((int(im[lane]) & 0xFFFF) << 16 | (int(re[lane]) & 0xFFFF)) << (32 * lane)
    return word


def unpack_row(word):
    """16 lanes of cplx16_t as two int64 arrays."""
    re = np.array([signed(word >> (32 * lane) & 0xFFFF, 16) for lane in range(LANES)])
    im = np.array([signed(word >> (32 * lane + 16) & 0xFFFF, 16) for lane in range(LANES)])
    return re.astype(np.int64), im.astype(np.int64)


def result_from_beats(beats, num_layer):
    """x, row_exp and flags of one zm_inv result from its NUM_LAYER inv_resp_t beats."""
    x = [[ZERO] * num_layer for _ in range(num_layer)]
    row_exp = [0] * num_layer
    fields = None
    for beat in beats:
        fields = unpack(INV_FIELDS, beat)
        p = fields["row"]
        re, im = unpack_row(fields["x_row"])
        row_exp[p] = signed(fields["row_exp"], 8)
        for q in range(p, num_layer):
            x[p][q] = (int(re[q]), int(im[q]))
    return {"x": x, "row_exp": row_exp, "singular_count": fields["singular_count"],
            "ill_conditioned": fields["ill_conditioned"], "fallback": fields["fallback"],
            "job": fields["job"], "granule": fields["granule"]}


# ----------------------------------------------------------------------------
# Arithmetic, section 4
# ----------------------------------------------------------------------------
def fmulx(a, b):
    """fmul without the limits of ufloat_t."""
    if a[0] == 0 or b[0] == 0:
        return ZERO
    product = a[0] * b[0]
    if product >= 1 << 31:
        mant, exp = rnd(product, 16), a[1] + b[1] + 1
    else:
        mant, exp = rnd(product, 15), a[1] + b[1]
    if mant == 1 << 16:
        mant, exp = 1 << 15, exp + 1
    return mant, exp


def rsqrt(value):
    mant, exp, _ = common.rsqrt(*value)
    return mant, exp


def bits_max(values):
    """Largest bits(v) over an integer array."""
    folded = np.where(values < 0, -values - 1, values)
    return int(folded.max()).bit_length() + 1


def rnd_array(values, shift):
    if shift <= 0:
        return values << -shift
    return (values + (1 << (shift - 1))) >> shift


def power_terms(layer_power, layers):
    """pw_l and sq_l of section 4.5, once per job."""
    pw = [ufl(int(layer_power[l]), 14) for l in range(layers)]
    return pw, [fmul(value, rsqrt(value)) for value in pw]


def hermitian_operand(x, layers):
    """x_lk of section 4.1 as two int64 arrays (layers, layers)."""
    x_re = np.zeros((layers, layers), dtype=np.int64)
    x_im = np.zeros((layers, layers), dtype=np.int64)
    for l in range(layers):
        for k in range(layers):
            re, im = x[l][k] if k >= l else (x[k][l][0], -x[k][l][1])
            x_re[l, k], x_im[l, k] = re, im
    return x_re, x_im


def w_product(h_re, h_im, x, row_exp, layers):
    """S_la of section 4.2, shape (layers, antennas), and the column shifts."""
    exps = list(row_exp[:layers])
    e_max = max(exps)
    shifts = np.array([min(5 + e_max - e, 33) for e in exps], dtype=np.int64)
    x_re, x_im = hermitian_operand(x, layers)
    h_re = np.asarray(h_re, dtype=np.int64)[:, :layers]
    h_im = np.asarray(h_im, dtype=np.int64)[:, :layers]

    # P_lak = x_lk h_ak, rounded by s_k
    p_re = x_re[:, None, :] * h_re[None, :, :] - x_im[:, None, :] * h_im[None, :, :]
    p_im = x_re[:, None, :] * h_im[None, :, :] + x_im[:, None, :] * h_re[None, :, :]
    half = np.left_shift(1, shifts - 1)
    s_re = ((p_re + half) >> shifts).sum(axis=2)
    s_im = ((p_im + half) >> shifts).sum(axis=2)
    return s_re, s_im, e_max


def columns(s_re, s_im, row_exp, e_max):
    """w_la, c_l, E_l and m_l of sections 4.3 and 4.4."""
    layers = s_re.shape[0]
    w_re = np.zeros_like(s_re)
    w_im = np.zeros_like(s_im)
    c, energy, peak = [], [], []
    for l in range(layers):
        k = max(0, max(bits_max(s_re[l]), bits_max(s_im[l])) - 16)
        w_re[l] = np.clip(rnd_array(s_re[l], k), -32767, 32767)
        w_im[l] = np.clip(rnd_array(s_im[l], k), -32767, 32767)
        c.append(row_exp[l] - e_max + k)
        energy.append(int(((w_re[l] ** 2 + w_im[l] ** 2 + 128) >> 8).sum()))
        peak.append(int(max(np.abs(w_re[l]).max(), np.abs(w_im[l]).max())))
    return w_re, w_im, c, energy, peak


def norm(pw, c, energy):
    """N of section 4.5 as (mant, exp)."""
    terms = []
    for l in range(len(c)):
        u_m, u_e = fmulx(pw[l], ufl(energy[l], 0))
        if u_m > 0:
            terms.append((u_m, u_e + 2 * c[l]))
    if not terms:
        return ZERO
    e_n = max(y for _, y in terms)
    total = 0
    for u_m, y in terms:
        shift = 11 + y - e_n
        total += u_m << shift if shift >= 0 else u_m >> -shift
    m_a, x_a = ufl(total, 11)
    return m_a, max(-128, min(127, x_a + e_n - 15))


def layer_gains(sq, r, c):
    """g_m,l and gamma_l of section 4.6."""
    gains = []
    for l in range(len(c)):
        g_m, g_e = fmulx(sq[l], r)
        gains.append((g_m, g_e + c[l] - 4))
    return gains


def weight_exponent(gains, peak):
    """e of section 4.7."""
    q = [(peak[l] * g_m).bit_length() - 1 + gamma
         for l, (g_m, gamma) in enumerate(gains) if peak[l] > 0 and g_m > 0]
    if not q:
        return 0
    return min(max(14 - max(q), 0), 15)


def weight_rows(w_re, w_im, gains, exponent, num_layer):
    """f_al of section 4.8, shape (antennas, num_layer)."""
    layers, antennas = w_re.shape
    f_re = np.zeros((antennas, num_layer), dtype=np.int64)
    f_im = np.zeros((antennas, num_layer), dtype=np.int64)
    for l, (g_m, gamma) in enumerate(gains):
        shift = max(-16, min(47, -(gamma + exponent)))
        f_re[:, l] = np.clip(rnd_array(w_re[l] * g_m, shift), -32768, 32767)
        f_im[:, l] = np.clip(rnd_array(-w_im[l] * g_m, shift), -32768, 32767)
    return f_re, f_im


def prb_weights(h_re, h_im, result, layers, pw, sq, num_layer):
    """Weight rows of one PRB.

    h_re and h_im are the channel rows (antennas, 16 lanes), result holds the
    zm_inv ``x`` (upper triangle of (re, im) pairs) and ``row_exp``, layers is
    L_j and pw, sq come from power_terms. Returns f_re and f_im of shape
    (antennas, num_layer), the exponent e and the intermediate values.
    """
    s_re, s_im, e_max = w_product(h_re, h_im, result["x"], result["row_exp"], layers)
    w_re, w_im, c, energy, peak = columns(s_re, s_im, result["row_exp"], e_max)
    total = norm(pw, c, energy)
    gains = layer_gains(sq, rsqrt(total), c)
    exponent = weight_exponent(gains, peak)
    f_re, f_im = weight_rows(w_re, w_im, gains, exponent, num_layer)
    return {"f_re": f_re, "f_im": f_im, "exponent": exponent, "norm": total, "gains": gains,
            "c": c, "energy": energy, "peak": peak, "e_max": e_max}


def weight_value(weights):
    """F_al as complex128 (antennas, num_layer), as zm_prec reads it."""
    return (weights["f_re"] + 1j * weights["f_im"]) * 2.0 ** -(15 + weights["exponent"])


# ----------------------------------------------------------------------------
# Gram and inverter of one PRB
# ----------------------------------------------------------------------------
def inverter_request(h_re, h_im, job, num_layer):
    """zm_inv request of one PRB from its channel rows, through the zm_gram model."""
    layers = active_layers(job.num_layers, num_layer)
    g_re, g_im, exp_g, _, _ = gram.granule_gram(h_re, h_im, layers, num_layer, job.chan_exp)
    rows = [[ZERO] * num_layer for _ in range(num_layer)]
    for p in range(num_layer):
        for q in range(p, num_layer):
            rows[p][q] = (int(g_re[p, q]), 0 if p == q else int(g_im[p, q]))
    return {"num_layers": layers, "gram_exp": exp_g, "diag_mant": job.alpha[0],
            "diag_exp": job.alpha[1], "layer_scale": [0x8000] * LANES, "gram": rows,
            "inv_mode": job.inv_mode, "neumann_factors": job.neumann_factors}


def invert(h_re, h_im, job, num_layer, pivot_min=PIVOT_MIN, resid_bound=RESID_BOUND):
    request = inverter_request(h_re, h_im, job, num_layer)
    return inv.invert(request, num_layer, pivot_min, resid_bound)


# ----------------------------------------------------------------------------
# Whole job
# ----------------------------------------------------------------------------
def record_beat(job, num_layer):
    return {"kind": WEIGHT_JOB, "tag": job.tag, "slot_num": job.slot_num,
            "prb_start": job.prb_start, "prb_count": job.prb_count,
            "num_layers": active_layers(job.num_layers, num_layer), "aborted": job.aborted,
            "prb": 0, "antenna": 0, "exponent": 0, "row": 0, "last": 0}


def job_beats(job, rows, num_ant, num_layer, results=None, pivot_min=PIVOT_MIN,
              resid_bound=RESID_BOUND):
    """Weight beats and done record of one job.

    rows holds prb_count x num_ant table rows as 512-bit integers, PRB by PRB.
    results, when given, holds one zm_inv result per PRB (as from
    result_from_beats) and replaces the zm_gram and zm_inv models.
    Returns (beats, done, weights), beats as field dictionaries with ``last``.
    """
    layers = active_layers(job.num_layers, num_layer)
    pw, sq = power_terms(job.layer_power, layers)
    beats = [record_beat(job, num_layer)]
    done = {"tag": job.tag, "slot_num": job.slot_num, "error": 0, "singular_count": 0,
            "residual_count": 0, "fallback_count": 0}
    weights = []
    for n in range(job.prb_count):
        lanes = [unpack_row(word) for word in rows[n * num_ant:(n + 1) * num_ant]]
        h_re = np.array([re for re, _ in lanes])
        h_im = np.array([im for _, im in lanes])
        if results is None:
            result = invert(h_re, h_im, job, num_layer, pivot_min, resid_bound)
        else:
            result = results[n]
        done["singular_count"] = min(0xFFFF, done["singular_count"] + result["singular_count"])
        done["residual_count"] = min(0xFFFF, done["residual_count"] + result["ill_conditioned"])
        done["fallback_count"] = min(0xFFFF, done["fallback_count"] + result["fallback"])

        prb = prb_weights(h_re, h_im, result, layers, pw, sq, num_layer)
        prb["result"] = result
        weights.append(prb)
        for a in range(num_ant):
            beats.append({"kind": WEIGHT_ROW, "tag": 0, "slot_num": 0, "prb_start": 0,
                          "prb_count": 0, "num_layers": 0, "aborted": 0,
                          "prb": job.prb_start + n, "antenna": a,
                          "exponent": prb["exponent"],
                          "row": pack_row(prb["f_re"][a], prb["f_im"][a]), "last": 0})
    beats[-1]["last"] = int(bool(job.last_in_slot))
    return beats, done, weights


def beats_match(expected, seen):
    """Compare two weight beats on the fields that their kind defines, and last."""
    names = RECORD_FIELDS if expected["kind"] == WEIGHT_JOB else ROW_FIELDS
    return all(expected[name] == seen[name] for name in names + ("last",))


# ----------------------------------------------------------------------------
# Testbench files
# ----------------------------------------------------------------------------
def hex_digits(fields):
    return (width_of(fields) + 3) // 4


def write_vectors(folder, jobs, rows, num_ant, num_layer, pivot_min=PIVOT_MIN,
                  resid_bound=RESID_BOUND):
    """Stimulus and expected files of the zm_dlw testbench.

    jobs.hex        one dlw_job_t per line in hexadecimal, as offered on job_in
    rows.hex        one 512-bit table row per line, PRB by PRB of each job in order
    expect_weights.hex
                    one line per weight beat, ``last`` then the weight_beat_t, both
                    in hexadecimal. Fields that the beat's kind does not define are 0
    expect_done.hex one dlw_done_t per line in job order
    expect_inv.hex  one inv_resp_t per line, the zm_inv model's result rows of every
                    PRB in request order, rows NUM_LAYER - 1 down to 0

    rows is a list per job of its 512-bit rows. Every number has a fixed number
    of digits, lower case, without prefix.
    """
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    job_lines, row_lines, weight_lines, done_lines, inv_lines = [], [], [], [], []
    digits = hex_digits(WEIGHT_FIELDS)
    for job, job_rows in zip(jobs, rows):
        job_lines.append(f"{job.word():0{hex_digits(JOB_FIELDS)}x}")
        row_lines += [f"{word:0128x}" for word in job_rows]
        beats, done, weights = job_beats(job, job_rows, num_ant, num_layer,
                                         pivot_min=pivot_min, resid_bound=resid_bound)
        weight_lines += [f"{beat['last']:x} {pack(WEIGHT_FIELDS, beat):0{digits}x}"
                         for beat in beats]
        done_lines.append(f"{pack(DONE_FIELDS, done):0{hex_digits(DONE_FIELDS)}x}")
        for n, prb in enumerate(weights):
            inv_lines += [f"{word:0{hex_digits(INV_FIELDS)}x}"
                          for word in result_words(prb["result"], job, n, num_layer)]
    files = {"jobs.hex": job_lines, "rows.hex": row_lines, "expect_weights.hex": weight_lines,
             "expect_done.hex": done_lines, "expect_inv.hex": inv_lines}
    for name, lines in files.items():
        (folder / name).write_text("".join(line + "\n" for line in lines))
    return files


def result_words(result, job, n, num_layer):
    """inv_resp_t beats of one zm_inv model result, row NUM_LAYER - 1 first."""
    words = []
    for p in range(num_layer - 1, -1, -1):
        lanes = [result["x"][p][q] if q >= p else ZERO for q in range(num_layer)]
        lanes += [ZERO] * (LANES - num_layer)
        diag = result["diag"][p]
        words.append(pack(INV_FIELDS, {
            "fallback": result["fallback"], "client": CLIENT_DOWNLINK, "job": job.tag,
            "granule": job.prb_start + n, "slot_buf": 0, "row": p,
            "row_exp": result["row_exp"][p], "diag": (diag[1] & 0xFF) << 16 | diag[0],
            "singular_count": result["singular_count"],
            "ill_conditioned": result["ill_conditioned"],
            "residual": (result["residual"][1] & 0xFF) << 16 | result["residual"][0],
            "x_row": pack_row([re for re, _ in lanes], [im for _, im in lanes])}))
    return words
