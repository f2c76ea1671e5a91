# ----------------------------------------------------------------------------
# link.py : uplink job simulation, transmitter to uncoded BER
# ----------------------------------------------------------------------------
import dataclasses

import numpy as np

from . import channel as channel_model
from . import constellation, ibdfe, quantizer

SC_PER_PRB = 12


@dataclasses.dataclass
class Job:
    num_ant: int = 64
    num_layer: int = 16
    prb_start: int = 0
    prb_count: int = 273
    bits_per_symbol: tuple = (2,)
    dft_spread: bool = True
    passes: int = 2
    granule: int = 4
    num_symbol: int = 14

    @property
    def num_subcarrier(self):
        return SC_PER_PRB * self.prb_count

    def layer_bits(self, layer):
        if len(self.bits_per_symbol) == 1:
            return self.bits_per_symbol[0]
        return self.bits_per_symbol[layer]


def noise_variance(snr_db):
    """Complex noise variance for an SNR per layer and antenna.

    Every link has unit mean gain and every layer unit symbol power, so the
    SNR is 1 / sigma_n^2.
    """
    return 10.0 ** (-snr_db / 10.0)


def ebn0_to_snr_db(ebn0_db, bits_per_symbol, num_ant):
    """SNR per layer and antenna for an Eb/N0 with Eb received over all antennas.

    This is the energy that the matched filter bound of the uplink paper uses.
    """
    return ebn0_db + 10.0 * np.log10(bits_per_symbol / num_ant)


def draw_channel(rng, job):
    """Granule-held channel of the job's subcarriers, shape (K, R, P)."""
    full = channel_model.rayleigh(rng, job.num_ant, job.num_layer)
    first = job.prb_start * SC_PER_PRB
    band = full[first:first + job.num_subcarrier]
    return channel_model.hold_per_granule(band, job.granule)


def transmit(rng, job):
    """Bits per layer and the frequency-domain symbols (T, K, P)."""
    bits = []
    samples = np.empty((job.num_symbol, job.num_subcarrier, job.num_layer), complex)
    for layer in range(job.num_layer):
        qm = job.layer_bits(layer)
        layer_bits = rng.integers(0, 2, (job.num_symbol, job.num_subcarrier * qm), dtype=np.int8)
        symbols = constellation.modulate(layer_bits, qm)
        if job.dft_spread:
            symbols = np.fft.fft(symbols, axis=-1, norm="ortho")
        samples[:, :, layer] = symbols
        bits.append(layer_bits)
    return bits, samples


def receive(rng, job, channel, samples, snr_db, adc_bits=None, load=None):
    """Antenna samples and the receiver's view of the channel and noise.

    Without adc_bits the noise is added per subcarrier. With adc_bits each
    antenna's 4,096-point time signal (noise over the whole band) is quantized
    I and Q apart with its own level, and the receiver uses the Bussgang channel
    alpha H and D = alpha^2 sigma_n^2 + sigma_d^2 of every antenna.
    """
    noise_var = noise_variance(snr_db)
    clean = np.einsum("krp,tkp->tkr", channel, samples)
    if adc_bits is None:
        shape = clean.shape
        noise = np.sqrt(noise_var / 2.0) * (rng.standard_normal(shape)
                                             + 1j * rng.standard_normal(shape))
        return clean + noise, channel, np.full(job.num_ant, noise_var)

    if load is None:
        load = quantizer.optimal_load(adc_bits)
    bins = channel_model.subcarrier_bins()
    first = job.prb_start * SC_PER_PRB
    job_bins = bins[first:first + job.num_subcarrier]
    grid = np.zeros((job.num_symbol, job.num_ant, channel_model.FFT_SIZE), complex)
    grid[:, :, job_bins] = np.swapaxes(clean, 1, 2)
    time = np.fft.ifft(grid, axis=-1, norm="ortho")
    time += np.sqrt(noise_var / 2.0) * (rng.standard_normal(time.shape)
                                        + 1j * rng.standard_normal(time.shape))
    sigma = np.sqrt(np.mean(np.abs(time) ** 2, axis=(0, 2)) / 2.0)
    quantized = quantizer.quantize(np.swapaxes(time, 0, 1), adc_bits, load, sigma)
    spectrum = np.fft.fft(np.swapaxes(quantized, 0, 1), axis=-1, norm="ortho")
    received = np.swapaxes(spectrum[:, :, job_bins], 1, 2)
    gain, total = quantizer.antenna_model(adc_bits, load, sigma, noise_var)
    return received, channel * gain[:, None], total


def detect(job, received, channel, noise_var, soft="bitwise"):
    """Run every pass of the IB-DFE receiver on one job.

    Returns one record per pass with the equalized symbols in decision order
    (time domain for DFT-spread), the error variance nu of every sample, the
    LLRs per layer, the Delta used by the pass and the X diagonal.
    """
    gram = ibdfe.gram(channel, noise_var)
    matched = ibdfe.matched_filter(channel, noise_var, received)
    delta = np.ones(job.num_layer)
    soft_mean = np.zeros_like(matched)
    records = []
    for number in range(job.passes):
        x_inverse = ibdfe.inverse(gram, delta)
        norm = ibdfe.normalization(x_inverse, per_re=not job.dft_spread)
        equalized = ibdfe.equalize_engine(gram, x_inverse, delta, matched, soft_mean, norm)
        if job.dft_spread:
            decided = np.fft.ifft(equalized, axis=1, norm="ortho")
            nu = np.broadcast_to(ibdfe.error_variance_block(x_inverse, delta), decided.shape)
        else:
            decided = equalized
            nu = np.broadcast_to(ibdfe.error_variance_re(x_inverse, delta), decided.shape)

        llr = []
        variance = np.empty(decided.shape)
        mean = np.empty(decided.shape, complex)
        for layer in range(job.num_layer):
            qm = job.layer_bits(layer)
            layer_llr = constellation.maxlog_llr(decided[:, :, layer], nu[:, :, layer], qm)
            llr.append(layer_llr)
            if soft == "exact":
                m, v = constellation.soft_exact(decided[:, :, layer], nu[:, :, layer], qm)
            else:
                m, v = constellation.soft_from_llr(layer_llr, qm)
            mean[:, :, layer] = m
            variance[:, :, layer] = v

        records.append({
            "pass": number,
            "delta": delta,
            "x_diag": ibdfe.diagonal(x_inverse),
            "symbols": decided,
            "nu": nu,
            "llr": llr,
            "sinr_db": ibdfe.sinr_db(np.mean(nu, axis=(0, 1))),
        })

        delta = ibdfe.layer_delta(variance)
        soft_mean = np.fft.fft(mean, axis=1, norm="ortho") if job.dft_spread else mean
    return records


def bit_errors(bits, llr):
    """Errors and bit count over all layers."""
    errors = sum(int(np.count_nonzero(constellation.hard_bits(l) != b)) for b, l in zip(bits, llr))
    total = sum(b.size for b in bits)
    return errors, total


def simulate(rng, job, snr_db, adc_bits=None, load=None, soft="bitwise"):
    """One drawn channel and slot, uncoded BER of every pass."""
    channel = draw_channel(rng, job)
    bits, samples = transmit(rng, job)
    received, channel_rx, noise_rx = receive(rng, job, channel, samples, snr_db, adc_bits, load)
    records = detect(job, received, channel_rx, noise_rx, soft)
    for record in records:
        record["errors"], record["bits"] = bit_errors(bits, record["llr"])
    return records
