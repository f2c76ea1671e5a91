# ----------------------------------------------------------------------------
# __init__.py : double-precision reference model
# ----------------------------------------------------------------------------
"""Double-precision reference model of the Zlarin-MIMO uplink and downlink.

Every figure here is computed in float64 and complex128 from the algorithm
specification and the two reference papers. The bit-true model lives beside
this package in zm_model.
"""

from . import channel, constellation, ibdfe, link, precoder, quantizer

__all__ = ["channel", "constellation", "ibdfe", "link", "precoder", "quantizer"]
