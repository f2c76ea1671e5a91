# ============================================================================
# invariants.py : per-pass gamma and inverse residual records
# ============================================================================

import numpy as np

from . import inv

SCALE_ONE = 0x8000


def ufloat_value(value):
    return value[0] * 2.0 ** (value[1] - 15)


def request_matrix(request, size):
    """M = S G S + beta I of one inverter request in double precision, active layers only."""
    layers = inv.effective_layers(request["num_layers"], size)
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


class PassFigures:
    """Figures of every pass of every multi-pass job, as the model computes them."""

    def __init__(self, num_layer):
        self.num_layer = num_layer
        self.lines = []

    def __call__(self, desc, pass_number, requests, inverses, statistics):
        final = int(pass_number == desc.passes - 1)
        for layer in range(statistics["layers"]):
            gain = statistics["gj"][layer]
            self.lines.append(f"pass {desc.tag} {desc.slot_num} {pass_number} {layer} "
                              f"{ufloat_value(gain):.9f} {statistics['gamma'][layer]} {final}")
        for granule, (request, result) in enumerate(zip(requests, inverses)):
            matrix = request_matrix(request, self.num_layer)
            condition = np.linalg.cond(matrix)
            self.lines.append(f"inversion {desc.tag} {desc.slot_num} {pass_number} {granule} "
                              f"{request.get('inv_mode', 0)} {condition:.6e} "
                              f"{ufloat_value(result['residual']):.9e} "
                              f"{result['ill_conditioned']} {result['fallback']}")

    def write(self, path):
        path.write_text("".join(line + "\n" for line in self.lines))
