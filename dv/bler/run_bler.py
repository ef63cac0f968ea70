import argparse
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from gsk_model import budget, coding, decoder, planner, reference, stimulus  # noqa: E402

PAYLOAD_BITS = 40
LIST_SIZE = 8
RNTI = 0x4B1D
EXTRA_RNTIS = [0x0001, 0x1234, 0xFFFE]
SCALE = 4.0  # 8-bit LLR units per unit of exact LLR
# Descriptor metric threshold at SCALE, per aggregation level: just above the largest winning
# metric of a correct decode near the BLER 1e-2 point. The noise-only run uses the AL4 value.
THRESHOLDS = {4: 512, 8: 640}
TARGET_BLER = 1e-2
GRIDS = {4: [-4.5, -4.25, -4.0, -3.75], 8: [-7.5, -7.25, -7.0, -6.75, -6.5]}
METHODS = ["fixed", "fixed, no threshold", "float CA-SCL", "float, fixed CRC rule"]


def one_frame(job):
    aggregation, es_n0, seed = job
    rng = np.random.default_rng(seed)
    e = 108 * aggregation
    plan = planner.dci_plan(PAYLOAD_BITS, e)
    payload = rng.integers(0, 2, PAYLOAD_BITS)
    llrs = stimulus.qpsk_awgn(coding.dci_encode(payload, RNTI, e), es_n0, rng)

    # fixed point
    channel = stimulus.ingest(stimulus.quantize(llrs, SCALE))
    recovered = coding.rate_recover(channel, plan.code)
    errors = []
    for threshold in (THRESHOLDS[aggregation], decoder.THRESHOLD_OFF):
        result = decoder.decode(plan, recovered, LIST_SIZE, [RNTI], threshold=threshold)
        errors.append(not (result.detected and np.array_equal(result.payload, payload)))

    # floating point
    exact = coding.rate_recover_float(llrs, plan.code)
    for crc_fork in (True, False):
        detected, decoded, _ = reference.float_scl(exact, plan, LIST_SIZE, [RNTI], crc_fork)
        errors.append(not (detected and np.array_equal(decoded, payload)))
    return errors


def noise_frame(job):
    es_n0, seed = job
    rng = np.random.default_rng(seed)
    plan = planner.dci_plan(PAYLOAD_BITS, 432)
    channel = stimulus.ingest(stimulus.quantize(stimulus.noise_llrs(432, es_n0, rng), SCALE))
    recovered = coding.rate_recover(channel, plan.code)
    out = []
    for threshold in (THRESHOLDS[4], decoder.THRESHOLD_OFF):
        for rntis in ([RNTI], [RNTI] + EXTRA_RNTIS):
            result = decoder.decode(plan, recovered, LIST_SIZE, rntis, threshold=threshold)
            out += [result.et_index / plan.n,
                    budget.cycle_fraction(plan, "large", result.et_index),
                    budget.cycle_fraction(plan, "small", result.et_index),
                    result.detected]
    return out


def crossing(grid, rates):
    """Es/N0 where the BLER falls through the target, interpolated in log BLER."""
    for k in range(len(grid) - 1):
        high, low = rates[k], rates[k + 1]
        if high >= TARGET_BLER > low:
            if low == 0:
                return grid[k + 1]
            t = (np.log10(high) - np.log10(TARGET_BLER)) / (np.log10(high) - np.log10(low))
            return grid[k] + t * (grid[k + 1] - grid[k])
    return float("nan")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=2000, help="frames per SNR point")
    parser.add_argument("--noise-frames", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--levels", default="4,8", help="aggregation levels to run")
    args = parser.parse_args()
    levels = [int(level) for level in args.levels.split(",")]
    start = time.time()
    print(f"A={PAYLOAD_BITS} K=64 N=512 L={LIST_SIZE}, LLR scale {SCALE}, thresholds "
          + ", ".join(f"AL{level} {THRESHOLDS[level]}" for level in levels))

    crossings = {}
    with Pool(args.workers) as pool:
        for aggregation in levels:
            grid = GRIDS[aggregation]
            rates = []
            for point, es_n0 in enumerate(grid):
                jobs = [(aggregation, es_n0, [aggregation, point, frame])
                        for frame in range(args.frames)]
                errors = np.array(pool.map(one_frame, jobs, chunksize=16))
                rates.append(errors.mean(axis=0))
                cells = "  ".join(f"{name} {rate:.4f}" for name, rate in zip(METHODS, rates[-1]))
                print(f"AL{aggregation} Es/N0 {es_n0:+.2f} dB  {cells}", flush=True)
            rates = np.array(rates)
            crossings[aggregation] = [crossing(grid, rates[:, m]) for m in range(len(METHODS))]
            fixed, fixed_off, exact, matched = crossings[aggregation]
            print(f"AL{aggregation} Es/N0 at BLER 1e-2: fixed {fixed:.2f} dB, fixed without "
                  f"threshold {fixed_off:.2f} dB, float CA-SCL {exact:.2f} dB, float with the "
                  f"fixed CRC rule {matched:.2f} dB")
            print(f"AL{aggregation} gap to float CA-SCL {fixed - exact:.2f} dB (target 0.30), "
                  f"to float with the same CRC rule {fixed - matched:.2f} dB", flush=True)

        if 4 not in crossings or args.noise_frames == 0:
            print(f"run time {time.time() - start:.0f} s")
            return
        es_n0 = crossings[4][0]
        if np.isnan(es_n0):
            print("AL4 never crosses BLER 1e-2 on its grid, noise-only run skipped")
            return
        jobs = [(es_n0, [99, frame]) for frame in range(args.noise_frames)]
        noise = np.array(pool.map(noise_frame, jobs, chunksize=16)).mean(axis=0)
    print(f"noise only, AL4, at {es_n0:.2f} dB (total power of signal plus noise), "
          f"{args.noise_frames} candidates")
    labels = [(f"threshold {THRESHOLDS[4]}", "1 RNTI"), (f"threshold {THRESHOLDS[4]}", "4 RNTIs"),
              ("CRC only", "1 RNTI"), ("CRC only", "4 RNTIs")]
    for k, (mode, rntis) in enumerate(labels):
        leaves, large, small, detected = noise[4 * k:4 * k + 4]
        print(f"  {mode}, {rntis}: leaves et_index/N {leaves:.3f}, budget cycles large "
              f"{large:.3f} small {small:.3f}, false detections {detected:.4f}")
    print(f"run time {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
