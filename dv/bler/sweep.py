import argparse

import run_bler
from run_bler import Setting

GATES = [0, 2, 4, 8]
PROFILES = {4: [(512, 0), (490, 11), (500, 14)], 8: [(640, 0), (600, 12), (620, 16)]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=500)
    parser.add_argument("--noise-frames", type=int, default=500)
    parser.add_argument("--workers", type=int, default=4)
    args = parser.parse_args()
    candidates = []
    for gate in GATES:
        for k in range(len(PROFILES[4])):
            candidates.append({level: Setting(PROFILES[level][k][0], gate,
                                              PROFILES[level][k][1]) for level in (4, 8)})
    figures, reference, float_detections = run_bler.evaluate(
        candidates, [4, 8], args.frames, args.noise_frames, args.workers)
    print(f"float CA-SCL at BLER 1e-2: AL4 {reference[4]:.2f} dB, AL8 {reference[8]:.2f} dB, "
          f"false detections with 4 RNTIs {float_detections} of {args.noise_frames}")
    print("AL4 setting | AL8 setting | gap AL4 | gap AL8 | cycles 1 RNTI | cycles 4 RNTIs | "
          "false detections 4 RNTIs | bound")
    for candidate, figure in zip(candidates, figures):
        one, four = figure["noise1"], figure["noise4"]
        print(f"{tuple(candidate[4])} | {tuple(candidate[8])} | {figure['gap'][4]:.2f} | "
              f"{figure['gap'][8]:.2f} | {one['large']:.3f}/{one['small']:.3f} | "
              f"{four['large']:.3f}/{four['small']:.3f} | {four['detections']} | "
              f"{four['bound']:.1e}", flush=True)


if __name__ == "__main__":
    main()
