import argparse

import run_bler
from run_bler import Setting

# Settings of the trade-off table: AL4 and AL8 (THRESHOLD, THRESHOLD_RAMP) under each gate
GATES = [0, 2, 4, 8]
PROFILES = {4: [(512, 0), (490, 11), (500, 14)], 8: [(640, 0), (600, 12), (620, 16)]}


def parse(text):
    """'T4,G4,R4;T8,G8,R8' as a setting per level."""
    return {level: Setting(*map(int, part.split(",")))
            for level, part in zip((4, 8), text.split(";"))}


def _levels(text):
    return [int(level) for level in text.split(",") if level]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=500)
    parser.add_argument("--noise-frames", type=int, default=500)
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--levels", default="4,8", help="aggregation levels, '' for none")
    parser.add_argument("--noise-levels", default="4,8",
                        help="aggregation levels of the noise-only candidates, '' for none")
    parser.add_argument("--points", default="",
                        help="Es/N0 points in dB in place of the level's grid, for example "
                        "'-7.5,-7.25,-7.0'")
    parser.add_argument("--seed-tag", type=int, default=None,
                        help="appended to every seed, for frames apart from the BLER run")
    parser.add_argument("--setting", action="append", type=parse,
                        help="T,G,R for AL4 then AL8, for example '490,4,12;560,4,12'")
    args = parser.parse_args()
    candidates = args.setting or [
        {level: Setting(PROFILES[level][k][0], gate, PROFILES[level][k][1]) for level in (4, 8)}
        for gate in GATES for k in range(len(PROFILES[4]))]
    levels = _levels(args.levels)
    noise_levels = _levels(args.noise_levels)
    if args.points:
        for level in levels:
            run_bler.GRIDS[level] = [float(point) for point in args.points.split(",")]
    figures, reference, float_detections = run_bler.evaluate(
        candidates, levels, args.frames, args.noise_frames, args.workers,
        noise_levels=noise_levels, seed_tag=args.seed_tag)
    print(f"float CA-SCL at BLER 1e-2: {reference}, false detections with 4 RNTIs "
          f"{float_detections} of {args.noise_frames}")
    print("AL4 setting | AL8 setting | gap AL4 | gap AL8 | noise level | cycles 1 RNTI | "
          "cycles 4 RNTIs | false detections 1 / 4 RNTIs | bound 4 RNTIs")
    for candidate, figure in zip(candidates, figures):
        gaps = [figure["gap"].get(level, float("nan")) for level in (4, 8)]
        head = f"{tuple(candidate[4])} | {tuple(candidate[8])} | {gaps[0]:.2f} | {gaps[1]:.2f}"
        if not figure["noise"]:
            print(head, flush=True)
        for level, noise in figure["noise"].items():
            one, four = noise[1], noise[4]
            print(f"{head} | AL{level} | {one['large']:.3f}/{one['small']:.3f} | "
                  f"{four['large']:.3f}/{four['small']:.3f} | {one['detections']} / "
                  f"{four['detections']} | {four['bound']:.1e}", flush=True)


if __name__ == "__main__":
    main()
