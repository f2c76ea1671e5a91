# ============================================================================
# feedback_bound.py : pass figures against the double-precision receiver
# ============================================================================
"""Relative errors of the gains, weights and kappa of one pass of a job.

The reference is the IB-DFE of zm_ideal on the Gram and layer scales of the
same inverter requests, so only the arithmetic of zm_inv and zm_dfe is
measured.
"""

import numpy as np

from zm_ideal import ibdfe
from zm_model import dfe, inv

# worst layer within 1 dB
BOUND = 10.0**0.1 - 1
SCALE_ONE = 0x8000
FIGURES = ("gain", "weight", "kappa")


def ufloat_value(value):
    return value[0] * 2.0 ** (value[1] - 15)


def reference(requests, num_layer):
    """X of every granule in double precision and Delta per layer."""
    layers = inv.effective_layers(requests[0]["num_layers"], num_layer)
    scales = np.array([min(requests[0]["layer_scale"][p], SCALE_ONE) for p in range(layers)])
    delta = (scales / SCALE_ONE) ** 2
    x = np.array([np.linalg.inv(inv.request_matrix(request, num_layer))
                  for request in requests])
    return x, delta


def pass_errors(desc, requests, statistics, num_layer):
    """Worst relative error over the granules of each figure, per layer."""
    x, delta = reference(requests, num_layer)
    layers = statistics["layers"]
    x, delta = x[:, :layers, :layers], delta[:layers]
    s = np.sqrt(delta)
    gain = ibdfe.normalization(x, per_re=not desc.waveform)
    if desc.waveform:
        weight = np.broadcast_to(1 / ibdfe.error_variance_block(x, delta), gain.shape)
    else:
        weight = 1 / ibdfe.error_variance_re(x, delta)
    seen_gain = np.array([[ufloat_value(c) for c in row[:layers]]
                          for row in statistics["gains"]])
    seen_weight = np.array([[ufloat_value(w) for w in row[:layers]]
                            for row in statistics["weights"]])
    kappa = np.array([dfe.kappa_value(k) for k in statistics["kappa"][:layers]])
    job_gain = np.mean(ibdfe.normalization(x), axis=0)
    return {
        "gain": np.max(np.abs(seen_gain * gain / s - 1), axis=0),
        "weight": np.max(np.abs(seen_weight / weight - 1), axis=0),
        "kappa": np.abs(kappa * job_gain - 1),
    }


class FeedbackBound:
    """Worst figures of the feedback passes of every multi-pass job of a run.

    Called as the model's figures_seen. Pass 0 is left out, as the first pass
    runs with Delta = 1 on every layer.
    """

    def __init__(self, num_layer):
        self.num_layer = num_layer
        self.rows = []

    def __call__(self, desc, pass_number, requests, inverses, statistics):
        if pass_number == 0:
            return
        errors = pass_errors(desc, requests, statistics, self.num_layer)
        scales = requests[0]["layer_scale"]
        for layer in range(statistics["layers"]):
            self.rows.append((desc.tag, pass_number, layer, scales[layer],
                              {name: float(errors[name][layer]) for name in FIGURES}))

    def worst(self):
        return {name: max((row[4][name] for row in self.rows), default=float("nan"))
                for name in FIGURES}

    def misses(self):
        return [row for row in self.rows
                if not all(row[4][name] <= BOUND for name in FIGURES)]
