# ============================================================================
# inv.py : bit-true exact-mode matrix inverter
# ============================================================================

import numpy as np

from . import common

ONE_Q16 = 1 << 16
HALF_Q16 = 1 << 15
PIVOT_ONE = 1 << 14
SCALE_ONE = 0x8000


# ----------------------------------------------------------------------------
# Integer helpers
# ----------------------------------------------------------------------------
def bits(value):
    """Shortest two's-complement width of an integer or (re, im) pair."""
    if isinstance(value, tuple):
        return max(bits(value[0]), bits(value[1]))
    if value < 0:
        value = -value - 1
    return value.bit_length() + 1


def msb(value):
    return value.bit_length() - 1


def shift_round(value, shift):
    """floor(value 2^shift + 1/2)."""
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> -shift


def scale(value, shift, width):
    shift = max(-40, min(31, shift))
    limit = 1 << (width - 1)
    return max(-limit, min(limit - 1, shift_round(value, shift)))


def scale16(value, shift):
    shift = max(-40, min(31, shift))
    return max(-32767, min(32767, shift_round(value, shift)))


def cscale(value, shift, width):
    return scale(value[0], shift, width), scale(value[1], shift, width)


def cscale16(value, shift):
    return scale16(value[0], shift), scale16(value[1], shift)


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def cmul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def conj(a):
    return a[0], -a[1]


def ufl(value, fraction):
    """Positive integer with the given fraction bits to (mant, exp)."""
    if value == 0:
        return 0, 0
    top = msb(value)
    mant = scale(value, 15 - top, 32)
    if mant == 1 << 16:
        return 0x8000, top + 1 - fraction
    return mant, top - fraction


def ufloat_greater(a, b):
    """a > b for (mant, exp) pairs, compared as values."""
    low = min(a[1], b[1])
    return a[0] << (a[1] - low) > b[0] << (b[1] - low)


def wrap8(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


# ----------------------------------------------------------------------------
# Forming
# ----------------------------------------------------------------------------
def layer_parameters(layer_scale, num_layers, gram_exp, diag_mant, diag_exp, size):
    t_beta = msb(diag_mant) + diag_exp - 14 if diag_mant > 0 else None
    params = []
    for q in range(size):
        s = min(layer_scale[q], SCALE_ONE) if q < num_layers else 0
        if s > 0:
            k = 15 - msb(s)
            m = s << k
            c = 0 if m == 1 << 15 else (1 if m < 46341 else 2)
            t = gram_exp - 2 * k + c
        else:
            k = m = 0
            t = None
        bounds = [value for value in (t, t_beta) if value is not None]
        f = (max(bounds) + 1) // 2 if bounds else 0
        params.append({"k": k, "m": m, "f": f})
    return params


def form(request, size):
    """Rows of M' (Q16.16, upper triangle) and the layer parameters."""
    num_layers = effective_layers(request["num_layers"], size)
    gram_exp = request["gram_exp"]
    diag_mant, diag_exp = request["diag_mant"], request["diag_exp"]
    params = layer_parameters(request["layer_scale"], num_layers, gram_exp, diag_mant,
                              diag_exp, size)
    rows = []
    for p in range(size):
        row = [(0, 0)] * size
        if p >= num_layers:
            row[p] = (HALF_Q16, 0)
            rows.append(row)
            continue
        for q in range(p, num_layers):
            g = request["gram"][p][q]
            if q == p:
                g = (g[0], 0)
            n = (params[p]["m"] * params[q]["m"] + HALF_Q16) >> 16
            v = (g[0] * n, g[1] * n)
            shift = gram_exp - 13 - (params[p]["k"] + params[p]["f"]) - \
                (params[q]["k"] + params[q]["f"])
            row[q] = cscale(v, max(-60, min(40, shift)), 32)
        load_shift = max(-60, min(40, diag_exp + 1 - 2 * params[p]["f"]))
        load = scale(diag_mant, load_shift, 32)
        row[p] = (sat32(row[p][0] + load), row[p][1])
        rows.append(row)
    return rows, params, num_layers


def effective_layers(num_layers, size):
    return max(1, min(size, num_layers))


# ----------------------------------------------------------------------------
# LDL^H with forward substitution
# ----------------------------------------------------------------------------
def ldl(rows, pivot_min):
    size = len(rows)
    slots = [list(row) for row in rows]
    floor_value = pivot_min if pivot_min else 1
    clamped = 0
    pivots = []
    for k in range(size):
        pivot_row = slots[k]
        d = pivot_row[k][0]
        if d < floor_value:
            d = floor_value
            clamped += 1
        pivot_row[k] = (d, 0)
        pivots.append(d)

        z = max(0, max(bits(pivot_row[j]) for j in range(size) if j != k) - 16)
        mantissas = [cscale16(pivot_row[j], -z) if j != k else (PIVOT_ONE, 0)
                     for j in range(size)]
        rho_mant, rho_exp, _ = common.recip(*ufl(d, 16))

        for i in range(k + 1, size):
            coupling = pivot_row[i]
            z_a = bits(coupling) - 16
            a = cscale16(coupling, -z_a)
            mu = (scale16(a[0] * rho_mant, -16), scale16(-(a[1] * rho_mant), -16))
            e_mu = z_a + rho_exp
            row = slots[i]
            for j in range(size):
                if k < j < i:
                    continue
                product = cmul(mu, mantissas[j])
                step = cscale(product, e_mu - 13 if j == k else e_mu + z - 15, 32)
                row[j] = (sat32(row[j][0] - step[0]), sat32(row[j][1] - step[1]))
    return slots, pivots, clamped


# ----------------------------------------------------------------------------
# Row scaling and products
# ----------------------------------------------------------------------------
def row_scaling(slots, pivots):
    size = len(slots)
    y_rows = []
    exponents = []
    for k in range(size):
        vector = [slots[k][j] if j < k else ((ONE_Q16, 0) if j == k else (0, 0))
                  for j in range(size)]
        z_y = max(0, max(bits(v) for v in vector) - 16)
        mantissas = [cscale16(v, -z_y) for v in vector]
        sigma_mant, sigma_exp, _ = common.rsqrt(*ufl(pivots[k], 16))
        y_rows.append([(scale16(w[0] * sigma_mant, -16), scale16(w[1] * sigma_mant, -16))
                       for w in mantissas])
        exponents.append(z_y + sigma_exp)
    return y_rows, exponents


def engine(left, right, shifts):
    """C_pq = sum over k of scale(left_pk right_kq, -t_k, 32), summed as a saturating tree."""
    size = len(left)
    result = []
    for p in range(size):
        row = []
        for q in range(size):
            terms = [cscale(cmul(left[p][k], right[k][q]), -shifts[k], 32) for k in range(size)]
            while len(terms) > 1:
                terms = [(sat32(low[0] + high[0]), sat32(low[1] + high[1]))
                         for low, high in zip(terms[0::2], terms[1::2])]
            row.append(terms[0])
        result.append(row)
    return result


# ----------------------------------------------------------------------------
# Output format and residual
# ----------------------------------------------------------------------------
def output_format(product, params, g, num_layers):
    """x_pq, e_p, X_pp and v_p from a product C with X' = C 2^(2 g - 26)."""
    size = len(product)
    v = [0] * size
    x = [[(0, 0)] * size for _ in range(size)]
    for p in range(size - 1, -1, -1):
        diagonal = product[p][p][0]
        v[p] = (msb(diagonal) - 24) // 2 if diagonal > 0 else 0
        for q in range(p, size):
            x[p][q] = cscale16(product[p][q], -(11 + v[p] + v[q]))
        x[p][p] = (x[p][p][0], 0) if diagonal > 0 else (0, 0)
    exponents = [wrap8(v[p] - params[p]["f"] + g) for p in range(size)]
    for p in range(num_layers, size):
        exponents[p] = 0
        for q in range(size):
            x[p][q] = (0, 0)
            x[q][p] = (0, 0)
    diag = []
    for p in range(size):
        value = x[p][p][0]
        if value == 0:
            diag.append((0, 0))
        elif value & 0x4000:
            diag.append((2 * value, wrap8(2 * exponents[p] - 1)))
        else:
            diag.append((4 * value, wrap8(2 * exponents[p] - 2)))
    return x, exponents, diag, v


def residual_operand(rows):
    """M' in Q2.14, both triangles rounded as they stand."""
    size = len(rows)
    m_full = [[rows[p][k] if k >= p else conj(rows[k][p]) for k in range(size)]
              for p in range(size)]
    return [[cscale16(m_full[p][k], -2) for k in range(size)] for p in range(size)]


def residual_entries(operand, x, v, g, num_layers, by_row):
    """Largest entry of I - M' X', each product lane scaled by v_q or by the row's v_p."""
    size = len(x)
    v_max = max(v[:num_layers])
    b_operand = [[x[k][q] if q >= k else conj(x[q][k]) for q in range(size)]
                 for k in range(size)]
    shifts = [4 + v_max - v[k] if k < num_layers else 4 for k in range(size)]
    check = engine(operand, b_operand, shifts)
    largest = 0
    for p in range(num_layers):
        for q in range(num_layers):
            identity = 1 << 24 if p == q else 0
            term = cscale(check[p][q], v_max + (v[p] if by_row else v[q]) + 2 * g - 1, 32)
            entry = (sat32(identity - term[0]), sat32(-term[1]))
            largest = max(largest, abs(entry[0]), abs(entry[1]))
    return largest


def residual(operand, x, v, g, num_layers):
    """Largest entry of I - M' X' as ufloat_t."""
    return ufl(residual_entries(operand, x, v, g, num_layers, False), 24)


def neumann_floor(v, g, num_layers):
    """2^(2 (v_max + g) - 15) in Q8.24, the rounding floor of a Neumann result."""
    exponent = 2 * (max(v[:num_layers]) + g) + 9
    if exponent > 30:
        return 1 << 31
    return 1 << exponent if exponent >= 0 else 0


def neumann_residual(operand, x, v, g, num_layers):
    """Largest entry of K R K^-1 with K = diag(2^v_p), or the rounding floor if larger."""
    largest = residual_entries(operand, x, v, g, num_layers, True)
    return ufl(max(largest, neumann_floor(v, g, num_layers)), 24)


# ----------------------------------------------------------------------------
# Neumann unit
# ----------------------------------------------------------------------------
NEUMANN_SHIFT = 4
SQUARE_SHIFT = 10


def hermitian_fill(held):
    """Engine operand from a held upper triangle."""
    size = len(held)
    return [[held[p][k] if k >= p else conj(held[k][p]) for k in range(size)]
            for p in range(size)]


def held_product(left, right, shift):
    """Upper triangle of the product of two held matrices, scaled into 16 bits."""
    size = len(left)
    product = engine(hermitian_fill(left), hermitian_fill(right), [NEUMANN_SHIFT] * size)
    held = [[(0, 0)] * size for _ in range(size)]
    for p in range(size):
        for q in range(p, size):
            held[p][q] = cscale16(product[p][q], -shift)
        held[p][p] = (held[p][p][0], 0)
    return held


def effective_factors(factors):
    return max(1, min(4, factors))


def neumann_series(operand, num_layers, factors):
    """Product C of the truncated series with its exponent g, X' = C 2^(2 g - 26)."""
    size = len(operand)

    # diagonal scales
    scales = [common.rsqrt(*ufl(max(operand[p][p][0], 1), 14))[:2] for p in range(size)]
    hm = [mant for mant, _ in scales]
    he = [exp for _, exp in scales]

    # matrix E and the first factor
    square = [[(0, 0)] * size for _ in range(size)]
    for p in range(size):
        for q in range(p + 1, size):
            u = cscale16((operand[p][q][0] * hm[q], operand[p][q][1] * hm[q]), he[q] - 15)
            square[p][q] = cscale16((-(u[0] * hm[p]), -(u[1] * hm[p])), he[p] - 15)
    factor = [list(row) for row in square]
    for p in range(size):
        factor[p][p] = (1 << 14, 0)
    fraction = 14

    # squares and factors
    for n in range(1, factors):
        square = held_product(square, square, SQUARE_SHIFT)
        plus_identity = [list(row) for row in square]
        for p in range(size):
            plus_identity[p][p] = (min(square[p][p][0] + (1 << 14), 32767), 0)
        factor = held_product(factor, plus_identity, 12 if n == 1 else 10)
        fraction = 12

    # result scaling
    he_max = max(he[:num_layers])
    d = [max(0, he_max - he[q]) for q in range(size)]
    product = [[(0, 0)] * size for _ in range(size)]
    for p in range(size):
        for q in range(p, size):
            t = factor[p][q]
            w = cscale16((t[0] * hm[q], t[1] * hm[q]), -(16 + d[q]))
            product[p][q] = cscale((w[0] * hm[p], w[1] * hm[p]), -(d[p] + fraction - 10), 32)
    return product, he_max + 1


# ----------------------------------------------------------------------------
# Whole inversion
# ----------------------------------------------------------------------------
def invert(request, size=16, pivot_min=0x0100, resid_bound=(0x8000, -5)):
    """Delivered result of one request, exact or Neumann by its inv_mode."""
    rows, params, num_layers = form(request, size)
    slots, pivots, clamped = ldl(rows, pivot_min)
    y_rows, y_exp = row_scaling(slots, pivots)

    # inverse product X' = Y^H Y
    g_max = max(y_exp[:num_layers])
    shifts = [min(63, 4 + 2 * max(0, g_max - y_exp[k])) if k < num_layers else 4
              for k in range(size)]
    left = [[conj(y_rows[k][p]) for k in range(size)] for p in range(size)]
    product = engine(left, y_rows, shifts)
    x, exponents, diag, v = output_format(product, params, g_max, num_layers)

    # residual on the equilibrated matrices
    operand = residual_operand(rows)
    resid = residual(operand, x, v, g_max, num_layers)
    result = {"x": x, "row_exp": exponents, "diag": diag, "singular_count": clamped,
              "ill_conditioned": int(ufloat_greater(resid, resid_bound)), "residual": resid,
              "fallback": 0, "num_layers": num_layers,
              "f": [param["f"] for param in params], "v": v, "g_max": g_max, "m_rows": rows}
    if not request.get("inv_mode", 0):
        return result

    # Neumann result, delivered unless its residual is above the bound
    factors = effective_factors(request.get("neumann_factors", 1))
    product, g = neumann_series(operand, num_layers, factors)
    x, exponents, diag, v = output_format(product, params, g, num_layers)
    resid = neumann_residual(operand, x, v, g, num_layers)
    if ufloat_greater(resid, resid_bound):
        result["fallback"] = 1
        result["neumann_residual"] = resid
        return result
    result.update({"x": x, "row_exp": exponents, "diag": diag, "ill_conditioned": 0,
                   "residual": resid, "v": v, "g_max": g, "neumann_residual": resid})
    return result


def delivered_value(result, p, q):
    """X_pq of the delivered result as a complex number."""
    if q >= p:
        entry = result["x"][p][q]
        value = complex(entry[0], entry[1])
    else:
        entry = result["x"][q][p]
        value = complex(entry[0], -entry[1])
    return value * 2.0 ** (result["row_exp"][p] + result["row_exp"][q] - 15)


def request_matrix(request, size=16):
    """M = S G S + beta I of one request in double precision, active layers only."""
    layers = effective_layers(request["num_layers"], size)
    gram = np.zeros((layers, layers), dtype=complex)
    unit = 2.0 ** (request["gram_exp"] - 15)
    for p in range(layers):
        for q in range(p, layers):
            real, imag = request["gram"][p][q]
            gram[p, q] = complex(real, 0 if p == q else imag) * unit
            gram[q, p] = np.conj(gram[p, q])
    scale = np.array([min(request["layer_scale"][p], SCALE_ONE) / SCALE_ONE
                      for p in range(layers)])
    beta = request["diag_mant"] * 2.0 ** (request["diag_exp"] - 15)
    return scale[:, None] * gram * scale[None, :] + beta * np.eye(layers)
