import argparse
import pickle
import sys
import time
from collections import namedtuple
from multiprocessing import Pool
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from gsk_model import budget, coding, decoder, planner, reference, stimulus  # noqa: E402

PAYLOAD_BITS = 40
LIST_SIZE = 8
RNTI = 0x4B1D
EXTRA_RNTIS = [0x0001, 0x1234, 0xFFFE]
SCALE = 4.0  # 8-bit LLR units per unit of exact LLR
TARGET_BLER = 1e-2
# Points past each crossing show whether the fixed-point curve stays below the target
GRIDS = {4: [-4.5, -4.25, -4.0, -3.75, -3.0, -2.0],
         8: [-7.5, -7.25, -7.0, -6.75, -6.5, -6.0, -5.0, -4.0, -3.0, -2.0]}
NOISE_POINTS = {4: -4.25, 8: -7.0}  # near each crossing, at the total power of signal plus noise
NOISE_SEEDS = {4: 99, 8: 98}
NOISE_ES_N0 = NOISE_POINTS[4]
CACHE = REPO / "build" / "bler"

Setting = namedtuple("Setting", "threshold crc_gate threshold_ramp")

# Recommended descriptor values per aggregation level at SCALE
RECOMMENDED = {4: Setting(490, 8, 12), 8: Setting(565, 8, 12)}
HARD_RULE = {4: Setting(512, 0, 0), 8: Setting(640, 0, 0)}


def _plan(aggregation):
    return planner.dci_plan(PAYLOAD_BITS, 108 * aggregation)


def _decode(plan, recovered, rnti, setting):
    return decoder.decode(plan, recovered, LIST_SIZE, rnti, threshold=setting.threshold,
                          crc_gate=setting.crc_gate, threshold_ramp=setting.threshold_ramp)


def signal_frame(job):
    """Errors of every setting on one frame, and of the floating-point CA-SCL when asked."""
    aggregation, es_n0, seed, settings, with_float = job
    rng = np.random.default_rng(seed)
    plan = _plan(aggregation)
    payload = rng.integers(0, 2, PAYLOAD_BITS)
    llrs = stimulus.qpsk_awgn(coding.dci_encode(payload, RNTI, plan.code.e), es_n0, rng)
    recovered = coding.rate_recover(stimulus.ingest(stimulus.quantize(llrs, SCALE)), plan.code)
    errors = []
    for setting in settings:
        result = _decode(plan, recovered, [RNTI], setting)
        errors.append(not (result.detected and np.array_equal(result.payload, payload)))
    if not with_float:
        return errors, None
    exact = coding.rate_recover_float(llrs, plan.code)
    detected, decoded, _ = reference.float_scl(exact, plan, LIST_SIZE, [RNTI])
    return errors, not (detected and np.array_equal(decoded, payload))


def noise_frame(job):
    """Per setting and RNTI count: et_index and detection. Then the CRC checks and mismatch
    magnitudes of a decode that never kills, and the float detection if asked."""
    level, seed, settings, with_float = job
    rng = np.random.default_rng(seed)
    plan = _plan(level)
    llrs = stimulus.noise_llrs(plan.code.e, NOISE_POINTS[level], rng)
    recovered = coding.rate_recover(stimulus.ingest(stimulus.quantize(llrs, SCALE)), plan.code)
    out = []
    for setting in settings:
        for rnti in ([RNTI], [RNTI] + EXTRA_RNTIS):
            result = _decode(plan, recovered, rnti, setting)
            out.append((result.et_index, result.detected))
    survey = _decode(plan, recovered, [RNTI], Setting(decoder.THRESHOLD_OFF, decoder.GATE_MAX, 0))
    out.append((survey.crc_checks, survey.crc_mismatches))
    if not with_float:
        return out, None
    exact = coding.rate_recover_float(llrs, plan.code)
    return out, reference.float_scl(exact, plan, LIST_SIZE, [RNTI] + EXTRA_RNTIS)[0]


def crossing(grid, rates, last=False):
    """Es/N0 where the BLER falls through the target, interpolated in log BLER.

    With last, the fall after which every point of the grid stays below the target.
    """
    steps = range(len(grid) - 1)
    if last:
        if rates[-1] >= TARGET_BLER:
            return float("nan")
        steps = [max((k for k in steps if rates[k] >= TARGET_BLER), default=-1)]
    for k in steps:
        if k < 0:
            return grid[0]
        high, low = rates[k], rates[k + 1]
        if high >= TARGET_BLER > low:
            if low == 0:
                return grid[k + 1]
            t = (np.log10(high) - np.log10(TARGET_BLER)) / (np.log10(high) - np.log10(low))
            return grid[k] + t * (grid[k + 1] - grid[k])
    return float("nan")


def _cached(pool, name, jobs, run):
    """Run jobs, taking the floating-point result of every frame from the cache when present."""
    path = CACHE / f"{name}_A{PAYLOAD_BITS}_L{LIST_SIZE}_x{SCALE:g}.pkl"
    cache = pickle.loads(path.read_bytes()) if path.exists() else {}
    results = pool.map(run, [job + (index not in cache,) for index, job in enumerate(jobs)],
                       chunksize=8)
    for index, (_, exact) in enumerate(results):
        if exact is not None:
            cache[index] = exact
    CACHE.mkdir(parents=True, exist_ok=True)
    path.write_bytes(pickle.dumps(cache))
    return [fixed for fixed, _ in results], [cache[index] for index in range(len(jobs))]


def _noise_figures(level, noise, candidates, figures):
    plan = _plan(level)
    first_crc = next(bit.leaf for bit in plan.info if bit.is_crc)
    checks = np.sum([frame[-1][0] for frame in noise], axis=0)
    mismatches = np.sum([frame[-1][1] for frame in noise], axis=0)
    for k, (figure, candidate) in enumerate(zip(figures, candidates)):
        # a noise path at p_j is killed when it mismatches with abs(lambda) >= gate
        gate = candidate[level].crc_gate
        kill = mismatches[:, gate:].sum(axis=1) / checks
        for r, rntis in enumerate((1, 4)):
            rows = [frame[2 * k + r] for frame in noise]
            stops = [row[0] for row in rows]
            # none seen reads as 3 in the count, the 95 % upper limit
            reach = max(sum(stop >= first_crc for stop in stops), 3) / len(stops)
            figure["noise"].setdefault(level, {})[rntis] = dict(
                leaves=np.mean(stops) / plan.n,
                large=np.mean([budget.cycle_fraction(plan, "large", s) for s in stops]),
                small=np.mean([budget.cycle_fraction(plan, "small", s) for s in stops]),
                detections=int(sum(row[1] for row in rows)), reach=reach,
                kill=kill, bound=reach * LIST_SIZE * rntis * np.prod(1 - kill))


def evaluate(candidates, levels, frames, noise_frames, workers=4, log=print, noise_levels=None,
             seed_tag=None):
    """BLER crossings and noise-only figures for candidate settings (each a level -> Setting).

    Noise-only candidates are run at every level of noise_levels (levels by default). A
    seed_tag is appended to every seed, for runs on frames apart from the recommended run.
    """
    figures = [dict(bler={}, crossing={}, gap={}, last_crossing={}, last_gap={}, noise={})
               for _ in candidates]
    reference_crossing = {}
    float_detections = {}
    tag = [] if seed_tag is None else [seed_tag]
    suffix = "" if seed_tag is None else f"_t{seed_tag}"
    with Pool(workers) as pool:
        for level in levels:
            grid = GRIDS[level]
            fixed_rates = []
            float_rates = []
            for point, es_n0 in enumerate(grid):
                jobs = [(level, es_n0, [level, point, frame] + tag, [c[level] for c in candidates])
                        for frame in range(frames)]
                fixed, exact = _cached(pool, f"float_al{level}_{es_n0:+.2f}{suffix}", jobs,
                                       signal_frame)
                fixed_rates.append(np.mean(fixed, axis=0))
                float_rates.append(float(np.mean(exact)))
                log(f"AL{level} {es_n0:+.2f} dB: float CA-SCL {float_rates[-1]:.4f}, fixed "
                    + " ".join(f"{rate:.4f}" for rate in fixed_rates[-1]))
            reference_crossing[level] = crossing(grid, float_rates)
            for k, figure in enumerate(figures):
                rates = [row[k] for row in fixed_rates]
                figure["bler"][level] = rates
                figure["crossing"][level] = crossing(grid, rates)
                figure["gap"][level] = figure["crossing"][level] - reference_crossing[level]
                figure["last_crossing"][level] = crossing(grid, rates, last=True)
                figure["last_gap"][level] = (figure["last_crossing"][level]
                                             - reference_crossing[level])

        if not noise_frames:
            return figures, reference_crossing, float_detections
        for level in levels if noise_levels is None else noise_levels:
            es_n0 = NOISE_POINTS[level]
            jobs = [(level, [NOISE_SEEDS[level], frame] + tag, [c[level] for c in candidates])
                    for frame in range(noise_frames)]
            noise, exact = _cached(pool, f"float_noise_al{level}_{es_n0:+.2f}{suffix}", jobs,
                                   noise_frame)
            _noise_figures(level, noise, candidates, figures)
            float_detections[level] = int(sum(exact))
    return figures, reference_crossing, float_detections


def report(figure, levels, float_detections, noise_frames, log=print):
    for level in levels:
        log(f"AL{level}: Es/N0 at BLER 1e-2 {figure['crossing'][level]:.2f} dB, gap to float "
            f"CA-SCL {figure['gap'][level]:.2f} dB (target 0.30); below 1e-2 for good from "
            f"{figure['last_crossing'][level]:.2f} dB, gap {figure['last_gap'][level]:.2f} dB")
    for level, detections in float_detections.items():
        for rntis in (1, 4):
            noise = figure["noise"][level][rntis]
            log(f"noise only, AL{level}, {NOISE_POINTS[level]:+.2f} dB, {rntis} RNTI(s), "
                f"{noise_frames} candidates: leaves {noise['leaves']:.3f}, budget cycles large "
                f"{noise['large']:.3f} small {noise['small']:.3f} (target 0.60), false "
                f"detections {noise['detections']}, reaching p_0 {noise['reach']:.3f}, mean CRC "
                f"kill probability {np.mean(noise['kill']):.3f}, false-detection bound "
                f"{noise['bound']:.2e}")
        log(f"float CA-SCL, AL{level}, 4 RNTIs: false detections {detections} of "
            f"{noise_frames}, bound {LIST_SIZE * 4 * 2.0 ** -24:.2e}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=2000, help="frames per SNR point")
    parser.add_argument("--noise-frames", type=int, default=2000)
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--levels", default="4,8", help="aggregation levels to run")
    args = parser.parse_args()
    levels = [int(level) for level in args.levels.split(",") if level]
    start = time.time()
    print(f"A={PAYLOAD_BITS} K=64 N=512 L={LIST_SIZE}, LLR scale {SCALE}, "
          + ", ".join(f"AL{level} {RECOMMENDED[level]}" for level in levels), flush=True)
    figures, _, float_detections = evaluate([RECOMMENDED], levels, args.frames,
                                            args.noise_frames, args.workers)
    report(figures[0], levels, float_detections, args.noise_frames)
    print(f"run time {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
