"""Short frame-error-rate checks of the decoder model"""
import logging
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import fer  # noqa: E402

log = logging.getLogger("test_fer_short")


def frame_error_rate(config, snr_db, frames=200, seed=5):
    tbp, codewords, llr, filler = fer.channel_frames(config, snr_db, seed, frames)
    hard = fer.decode_fixed(config, llr, filler)
    kprime = tbp["KPRIME"]
    return float(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1).mean())


def test_high_snr_decodes():
    for config in fer.CONFIGS:
        rate = frame_error_rate(config, config["start"] + 3.0, frames=40)
        log.info("%s at %.1f dB: FER %.3f", config["name"], config["start"] + 3.0, rate)
        assert rate == 0.0, config["name"]


def test_fer_falls_with_snr():
    for config in (fer.CONFIGS[3],):
        rates = []
        for snr_db in (config["start"] - 1.5, config["start"] - 0.5, config["start"] + 0.5):
            rates.append(frame_error_rate(config, snr_db, frames=200))
            log.info("%s at %.1f dB: FER %.3f", config["name"], snr_db, rates[-1])
        assert rates[0] > 0.1 and rates[0] > rates[1] >= rates[2], rates
