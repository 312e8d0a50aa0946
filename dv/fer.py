#!/usr/bin/env python3
"""Frame error rate of the fixed-point decoder model"""
import argparse
import math
import sys
import time
import zlib
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent / "model"))
from nrv_model import decoder, encode, graph, params, ratematch  # noqa: E402

TARGET_FER = 1e-2
GAP_LIMIT_DB = 0.3
FILLER_FLOAT_LLR = 100.0

# Lifting size 64 on both graphs, two code rates each
CONFIGS = [
    {"name": "BG1 R=1/3", "bg": 1, "a": 1392, "e": 4224, "start": -0.5},
    {"name": "BG1 R=2/3", "bg": 1, "a": 1392, "e": 2112, "start": 4.0},
    {"name": "BG2 R=1/5", "bg": 2, "a": 552, "e": 2840, "start": -2.5},
    {"name": "BG2 R=1/2", "bg": 2, "a": 552, "e": 1136, "start": 2.0},
]

# Fixed-point settings: soft bits carry LLR x SOFT_SCALE, the core shift and the min-sum offset
SOFT_SCALE = 4.0
SHIFT = 0
OFFSET = 2
MAX_ITER = 8


def code_params(config):
    desc = {"opcode": 1, "bg2": int(config["bg"] == 2), "A": config["a"], "G": config["e"], "Qm": 2, "NL": 1,
            "rv": 0, "lbrm_en": 0, "tbs_lbrm": 0, "max_iter": MAX_ITER, "pool_en": 0, "iter_cap": 0,
            "harq_en": 0, "harq_addr": 0}
    tbp = params.derive(desc)
    assert not tbp["ERR"], tbp["error"]
    assert tbp["ZC"] == 64 and tbp["C"] == 1, config["name"]
    return tbp


def channel_frames(config, snr_db, seed, frames):
    """Codewords and per-position channel LLRs in codeword order for QPSK over AWGN at Es/N0 = snr_db."""
    tbp = code_params(config)
    bg, zc, e = config["bg"], tbp["ZC"], config["e"]
    rng = np.random.default_rng(seed)
    length = graph.COLUMNS[bg] * zc
    order = ratematch.selection(e, tbp["K0"], tbp["NCB"], ratematch.filler_range(tbp)) + 2 * zc
    bits = np.zeros((frames, tbp["K"]), dtype=np.uint8)
    bits[:, :tbp["KPRIME"]] = rng.integers(0, 2, (frames, tbp["KPRIME"]))
    codewords = encode.encode(bits, bg, zc)

    # Each QPSK component carries one coded bit at amplitude 1/sqrt(2)
    n0 = 10 ** (-snr_db / 10)
    sent = (1 - 2 * codewords[:, order].astype(float)) / math.sqrt(2)
    received = sent + rng.normal(0, math.sqrt(n0 / 2), sent.shape)
    llr = np.zeros((frames, length))
    llr[:, order] = 2 * math.sqrt(2) * received / n0
    filler = np.zeros(length, dtype=bool)
    filler[tbp["KPRIME"]:tbp["K"]] = True
    return tbp, codewords, llr, filler


def decode_fixed(config, llr, filler):
    """Model decode of soft bits quantized to 8 bits, as rate recovery would load them."""
    soft = np.clip(np.round(llr * SOFT_SCALE), -127, 127).astype(np.int64)
    soft[:, filler] = 127
    channel = decoder.quantize(soft, filler[None, :], SHIFT)
    posterior, _, _ = decoder.decode_batch(channel, config["bg"], 64, MAX_ITER, OFFSET, et_en=True)
    return (posterior < 0).astype(np.uint8)


def decode_py3gpp(config, llr, filler):
    """py3gpp's layered decoder in floating point on the same LLRs."""
    from py3gpp.nrLDPCDecode import nrLDPCDecode
    values = llr.copy()
    values[:, filler] = FILLER_FLOAT_LLR
    hard, _ = nrLDPCDecode(values[:, 128:].T.copy(), config["bg"], MAX_ITER)
    return hard.T.astype(np.uint8)


def decode_sum_product(config, llr, filler, iterations=MAX_ITER):
    """Floating-point layered sum-product in the model's layer order."""
    bg, zc = config["bg"], 64
    posterior = llr.copy()
    posterior[:, filler] = FILLER_FLOAT_LLR
    rows = graph.row_edges(bg, zc)
    index = graph.row_index(bg, zc)
    messages = np.zeros((len(llr), sum(len(r[0]) for r in rows), zc))
    for _ in range(iterations):
        for layer in decoder.layer_order(bg):
            numbers = rows[layer][0]
            variables = index[layer]
            q = posterior[:, variables] - messages[:, numbers]
            magnitude = np.clip(np.abs(q), 1e-9, 40.0)
            phi = -np.log(np.tanh(magnitude / 2))
            others = np.clip(phi.sum(axis=1, keepdims=True) - phi, 1e-9, 40.0)
            sign = np.where(q < 0, -1.0, 1.0)
            new = np.prod(sign, axis=1, keepdims=True) * sign * -np.log(np.tanh(others / 2))
            messages[:, numbers] = new
            posterior[:, variables] = q + new
    return (posterior < 0).astype(np.uint8)


DECODERS = {"model": decode_fixed, "py3gpp": decode_py3gpp, "sum-product": decode_sum_product}


def frame_errors(job):
    config, decoder_name, snr_db, seed, frames = job
    tbp, codewords, llr, filler = channel_frames(config, snr_db, seed, frames)
    hard = DECODERS[decoder_name](config, llr, filler)
    kprime = tbp["KPRIME"]
    return int(np.any(hard[:, :kprime] != codewords[:, :kprime], axis=1).sum()), frames


def seed_of(config, snr_db, round_index, worker):
    return zlib.crc32(f"{config['name']} {snr_db:.3f} {round_index} {worker}".encode())


def measure(pool, workers, config, decoder_name, snr_db, max_frames, min_errors, chunk):
    """FER at one SNR, in rounds of one chunk per worker, until enough errors or frames."""
    errors = frames = 0
    round_index = 0
    while frames < max_frames and errors < min_errors:
        jobs = [(config, decoder_name, snr_db, seed_of(config, snr_db, round_index, worker), chunk)
                for worker in range(workers)]
        for bad, count in pool.map(frame_errors, jobs):
            errors += bad
            frames += count
        round_index += 1
    return errors, frames


def snr_at_target(pool, workers, config, decoder_name, start, step, max_frames, min_errors, chunk, log):
    """Walk the SNR in fixed steps until FER 1e-2 is bracketed, then interpolate log FER."""
    results = {}

    def fer(snr_db):
        key = round(snr_db, 3)
        if key not in results:
            errors, frames = measure(pool, workers, config, decoder_name, snr_db, max_frames, min_errors, chunk)
            results[key] = (errors, frames)
            log(f"  {decoder_name:11s} {config['name']}: Es/N0 {snr_db:5.2f} dB  FER {errors}/{frames} = "
                f"{errors / frames:.4f}")
        errors, frames = results[key]
        return errors / frames

    def log_fer(snr_db):
        # Count half an error at a point without errors so the interpolation stays finite.
        errors, frames = results[round(snr_db, 3)]
        return math.log10(max(errors, 0.5) / frames)

    snr_db = start
    for _ in range(24):
        if fer(snr_db) > TARGET_FER:
            if fer(snr_db + step) <= TARGET_FER:
                low, high = snr_db, snr_db + step
                break
            snr_db += step
        else:
            snr_db -= step
    else:
        raise RuntimeError(f"{decoder_name} {config['name']}: FER {TARGET_FER} not bracketed")
    fer_low, fer_high = log_fer(low), log_fer(high)
    target = math.log10(TARGET_FER)
    fraction = (fer_low - target) / (fer_low - fer_high) if fer_low > fer_high else 0.5
    return low + (high - low) * min(max(fraction, 0.0), 1.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--model-frames", type=int, default=4000)
    parser.add_argument("--peer-frames", type=int, default=400)
    parser.add_argument("--errors", type=int, default=40)
    args = parser.parse_args()

    started = time.time()

    def log(text):
        print(f"[{time.time() - started:7.1f} s] {text}", flush=True)

    log(f"fer: layer order of the model, shift {SHIFT}, offset {OFFSET}, soft scale {SOFT_SCALE}, "
        f"{MAX_ITER} iterations, {args.workers} workers")
    rows = []
    with Pool(args.workers) as pool:
        for config in CONFIGS:
            log(f"fer: {config['name']}, A={config['a']}, E={config['e']}, Zc=64")
            model = snr_at_target(pool, args.workers, config, "model", config["start"], args.step,
                                  args.model_frames, args.errors, 250, log)

            # Start the peers where they usually cross, to keep their walks short
            peer_start = round((model + 0.75) / args.step) * args.step
            peer = snr_at_target(pool, args.workers, config, "py3gpp", peer_start, args.step, args.peer_frames,
                                 args.errors, 25, log)
            sum_product_start = round((model - 0.25) / args.step) * args.step
            sum_product = snr_at_target(pool, args.workers, config, "sum-product", sum_product_start, args.step,
                                        args.model_frames, args.errors, 250, log)
            rows.append((config["name"], model, peer, sum_product))
            log(f"fer: {config['name']}: model {model:.2f} dB, py3gpp {peer:.2f} dB, sum-product "
                f"{sum_product:.2f} dB")

    print()
    print(f"{'Code':12s} {'model':>8s} {'py3gpp':>8s} {'gap':>6s} {'sum-prod':>9s} {'gap':>6s}   Es/N0 at FER 1e-2")
    worst = -math.inf
    for name, model, peer, sum_product in rows:
        gap_peer = model - peer
        gap_sp = model - sum_product
        worst = max(worst, gap_peer)
        print(f"{name:12s} {model:8.2f} {peer:8.2f} {gap_peer:6.2f} {sum_product:9.2f} {gap_sp:6.2f}")
    log(f"fer: largest gap to py3gpp {worst:.2f} dB, limit {GAP_LIMIT_DB} dB")
    return 0 if worst <= GAP_LIMIT_DB else 1


if __name__ == "__main__":
    sys.exit(main())
