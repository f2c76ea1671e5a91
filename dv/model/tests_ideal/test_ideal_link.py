# ----------------------------------------------------------------------------
# test_ideal_link.py : channel statistics and end-to-end receiver
# ----------------------------------------------------------------------------
import numpy as np

from zm_ideal import channel, link


def test_unit_mean_link_gain():
    rng = np.random.default_rng(1)
    response = channel.rayleigh(rng, 16, 8)
    assert response.shape == (3276, 16, 8)
    assert abs(np.mean(np.abs(response) ** 2) - 1.0) < 0.05


def test_granule_hold():
    rng = np.random.default_rng(2)
    response = channel.rayleigh(rng, 2, 2)
    held = channel.hold_per_granule(response, 12)
    assert np.array_equal(held[12:24], np.broadcast_to(response[12], (12, 2, 2)))


def test_high_snr_is_error_free():
    rng = np.random.default_rng(3)
    job = link.Job(num_ant=32, num_layer=8, prb_count=4, bits_per_symbol=(8,),
                   num_symbol=2, passes=1, dft_spread=False)
    records = link.simulate(rng, job, 40.0)
    assert records[0]["errors"] == 0


def test_second_pass_gains_with_two_bit_adc():
    rng = np.random.default_rng(4)
    job = link.Job(num_ant=32, num_layer=8, prb_count=50, num_symbol=4, passes=2)
    errors = np.zeros(2)
    for _ in range(2):
        records = link.simulate(rng, job, link.ebn0_to_snr_db(6.0, 2, 32), adc_bits=2)
        errors += [record["errors"] for record in records]
    assert errors[1] < errors[0]
