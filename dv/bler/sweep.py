import argparse
from multiprocessing import Pool

import numpy as np

import run_bler
from run_bler import CROSSING, FLOOR_STEPS, LEVELS, Setting

def parse(text):
    return Setting(*map(int, text.split(",")))


def kill_job(job):
    """Per setting: the frame decodes right with neither limit nor gate and is lost."""
    level, a, n_max_log2, es_n0, frame, settings = job
    errors, _ = run_bler.signal_job((level, a, n_max_log2, es_n0, frame,
                                     [None] + settings, False))
    return [not errors[0] and error for error in errors[1:]]


def run_kills(pool, settings, frames, levels, log):
    totals = np.zeros(len(settings), dtype=np.int64)
    count = 0
    for level in levels:
        for a in run_bler.sizes_of(level):
            for n_max_log2 in (9, 10):
                n = run_bler.plan_of(level, a, n_max_log2).n
                if n_max_log2 == 10 and n != 1024:
                    continue
                for step in FLOOR_STEPS[::3]:
                    es_n0 = CROSSING[level] + step
                    jobs = [(level, a, n_max_log2, es_n0, frame, settings)
                            for frame in range(frames)]
                    kills = np.sum(pool.map(kill_job, jobs, chunksize=4), axis=0)
                    totals += kills
                    count += frames
                    log(f"kills AL{level} A={a} N={n} {es_n0:+.2f} dB, {frames} frames: "
                        + " ".join(str(int(k)) for k in kills))
    for setting, total in zip(settings, totals):
        log(f"{tuple(setting)}: {total} correct frames lost of {count}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts", default="kills,noise")
    parser.add_argument("--gap-frames", type=int, default=400)
    parser.add_argument("--frames", type=int, default=100, help="signal frames a point")
    parser.add_argument("--noise-frames", type=int, default=50)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--levels", default=",".join(map(str, LEVELS)))
    parser.add_argument("--list-sizes", default="8,4")
    parser.add_argument("--setting", action="append", type=parse,
                        help="BASE_FACTOR,SLOPE_FACTOR,GATE_FACTOR, for example '13,61,0'")
    args = parser.parse_args()
    settings = args.setting or [run_bler.RECOMMENDED]
    levels = [int(level) for level in args.levels.split(",") if level]
    list_sizes = [int(size) for size in args.list_sizes.split(",") if size]
    print("settings: " + ", ".join(f"{k} {tuple(s)}" for k, s in enumerate(settings)),
          flush=True)

    def log(text):
        print(text, flush=True)

    with Pool(args.workers) as pool:
        if "gap" in args.parts:
            specs = tuple(run_bler.Fixed(setting) for setting in settings) + (run_bler.CA_SCL,)
            run_bler.run_gap(pool, specs, args.gap_frames, levels, log, run_bler.CACHE)
        if "kills" in args.parts:
            run_kills(pool, settings, args.frames, levels, log)
        if "noise" in args.parts:
            table = run_bler.run_noise(pool, settings, args.noise_frames, levels,
                                       run_bler.NOISE_POINTS, list_sizes, log)
            run_bler.noise_summary(table, settings, log)


if __name__ == "__main__":
    main()
