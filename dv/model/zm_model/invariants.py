# ============================================================================
# invariants.py : per-pass gamma and inverse residual records
# ============================================================================

import numpy as np

from . import inv


def ufloat_value(value):
    return value[0] * 2.0 ** (value[1] - 15)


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
            matrix = inv.request_matrix(request, self.num_layer)
            condition = np.linalg.cond(matrix)
            self.lines.append(f"inversion {desc.tag} {desc.slot_num} {pass_number} {granule} "
                              f"{request.get('inv_mode', 0)} {condition:.6e} "
                              f"{ufloat_value(result['residual']):.9e} "
                              f"{result['ill_conditioned']} {result['fallback']}")

    def write(self, path):
        path.write_text("".join(line + "\n" for line in self.lines))
