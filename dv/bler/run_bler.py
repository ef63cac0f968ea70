import argparse
import pickle
import subprocess
import sys
import time
import zlib
from multiprocessing import Pool
from pathlib import Path
from typing import NamedTuple

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from gsk_model import budget, coding, decoder, float_list, planner, reference  # noqa: E402
from gsk_model import stimulus  # noqa: E402
from gsk_model.decoder import Limit  # noqa: E402

PAYLOAD_BITS = 40
LIST_SIZE = 8
RNTI = 0x4B1D
EXTRA_RNTIS = [0x0001, 0x1234, 0xFFFE]
SCALE = 4.0  # 8-bit LLR units per unit of exact LLR
TARGET_BLER = 1e-2
LEVELS = (1, 2, 4, 8, 16)
BOOTSTRAP = 1000
CACHE = REPO / "build" / "bler"


class Setting(NamedTuple):
    """BASE_FACTOR, SLOPE_FACTOR and GATE_FACTOR of the descriptor, with LIMIT_ENABLE set."""

    base_factor: int
    slope_factor: int
    gate_factor: int

    @property
    def limit(self):
        return Limit(self.base_factor, self.slope_factor)


def decode_with(plan, llrs, list_size, rnti, setting):
    """Decode at a setting, or with neither limit nor gate when it is None."""
    if setting is None:
        return decoder.decode(plan, llrs, list_size, rnti)
    return decoder.decode(plan, llrs, list_size, rnti, limit=setting.limit,
                          gate_factor=setting.gate_factor)


# Recommended factors, one setting for every level, N and payload size
RECOMMENDED = Setting(11, 56, 32)

# Es/N0 near the floating-point crossing of BLER 1e-2 at A = 40, used to place the grids
CROSSING = {1: 3.25, 2: -1.0, 4: -4.25, 8: -7.25, 16: -10.25}
GAP_STEPS = [-0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0]  # dB from the crossing
NEIGHBOUR_STEPS = [0.0, 3.0]
FLOOR_STEPS = [0.0, 0.5, 1.0, 1.5, 2.0, 2.5, 3.0]  # dB above the crossing
FLOOR_MARGIN = 0.3  # the floating-point point sits this far below

# Noise-only candidates: LLR scales from the AL16 crossing to the AL1 crossing
NOISE_POINTS = (CROSSING[16], CROSSING[4], CROSSING[1])
NOISE_SIZES = (12, 40, 84, 140)
BUILD_OF = {8: "large", 4: "small"}
N_MAX_OF = {"large": (9, 10), "small": (9,)}


def seed(*parts):
    return zlib.crc32(repr(parts).encode())


def plan_of(level, a=PAYLOAD_BITS, n_max_log2=9):
    return planner.dci_plan(a, 108 * level, n_max_log2)


def sizes_of(level):
    return [a for a in NOISE_SIZES if a + 24 <= 108 * level]


def recovered_of(plan, channel):
    return coding.rate_recover(stimulus.ingest(stimulus.quantize(channel, SCALE)), plan.code)


# FALSE-DETECTION SURVEY
BRANCH_CAP = 256  # live tail branches of one candidate before random thinning


class TailSurvey(decoder.ListDecoder):
    """Decoder that follows every way a path can pass the CRC bits after the last fork.

    No path forks or clones after the last payload leaf, so from there on every path meets
    its CRC bits and the limit on its own. Each tail bit is taken as a fair coin against the
    expected bit of one RNTI. A path goes on with its hard decision at half its weight, and
    below the gate of that bit it also goes on with the other bit at half its weight and the
    gate cost, as the core takes a mismatch there. The tail keeps the hard rule, so this
    happens only in a decoder that gates the tail. Every branch decodes on and meets the
    limit on its own. Branches alive at the end count their weight times the number of RNTIs
    in the mask when the tail starts (a union bound over the RNTIs).

    Past BRANCH_CAP branches each one is kept with probability BRANCH_CAP / count and its
    weight divided by that, so the estimate stays unbiased.
    """

    def __init__(self, *args, seed=0, **kwargs):
        super().__init__(*args, **kwargs)
        last = max(bit.leaf for bit in self.plan.info if not bit.is_crc)
        self.tail = {bit.index for bit in self.plan.info if bit.is_crc and bit.leaf > last}
        self.rntis = None  # per branch, from the mask when the tail starts
        self.branch_weight = np.ones(self.size)
        self.tail_flips = 0
        self.thinned = 0
        self.random = np.random.default_rng(seed)

    def _branch(self, source):
        self.size = len(source)
        self._gather(source)
        self.metric = self.metric[source]
        self.active = self.active[source]
        self.branch_weight = self.branch_weight[source]
        self.rntis = self.rntis[source]

    def _crc_check(self, j, llr):
        if j not in self.tail:
            return super()._crc_check(j, llr)
        if self.rntis is None:
            self.rntis = np.array([bin(int(m)).count("1") for m in self.mask])

        # drop the dead, then one branch per way the bit can pass
        live = np.flatnonzero(self.active)
        gated = live[np.abs(llr[live]) < self.gate_at(j)]
        source = np.concatenate([live, gated])
        taken = np.concatenate([decoder.hard(llr[live]), 1 - decoder.hard(llr[gated])])
        cost = np.concatenate([np.zeros(len(live), dtype=np.int64), np.abs(llr[gated])])
        self.tail_flips += len(gated)
        self._branch(source)
        self.branch_weight = self.branch_weight * 0.5
        self.metric = np.minimum(self.metric + cost, decoder.METRIC_MAX)

        # thin at random past the cap
        if self.size > BRANCH_CAP:
            keep = self.random.random(self.size) < BRANCH_CAP / self.size
            self.branch_weight = np.where(keep, self.branch_weight * self.size / BRANCH_CAP, 0)
            self.active &= keep
            self.thinned += 1
        return taken

    def weight(self):
        if not self.active.any():
            return 0.0
        rntis = self.rntis
        if rntis is None:
            rntis = np.array([bin(int(m)).count("1") for m in self.mask])
        return float((rntis * self.active * self.branch_weight).sum())

    def _result(self, et_index):
        return et_index


def survey(plan, llrs, list_size, rnti, setting, thinning_seed=0):
    dec = TailSurvey(plan, list_size, rnti, None, coding.llr_scale(llrs, plan.code),
                     setting.limit, gate_factor=setting.gate_factor, seed=thinning_seed)
    dec.run(llrs)
    return dec.weight()


def tail_bound(list_size, rntis, a, level):
    """L R 2^-t: every path alive at the end, t CRC bits after the last payload leaf."""
    plan = plan_of(level, a)
    last = max(bit.leaf for bit in plan.info if not bit.is_crc)
    t = sum(bit.is_crc and bit.leaf > last for bit in plan.info)
    return list_size * rntis * 2.0 ** -t


def float_weight(list_size, rntis):
    """The same count for the floating-point CA-SCL: L paths, every CRC bit checked at the end."""
    return list_size * rntis * 2.0 ** -24


# JOBS
def signal_frame(level, a, n_max_log2, es_n0, frame):
    rng = np.random.default_rng(seed("signal", level, a, n_max_log2, es_n0, frame))
    plan = plan_of(level, a, n_max_log2)
    payload = rng.integers(0, 2, a)
    channel = stimulus.qpsk_awgn(coding.dci_encode(payload, RNTI, plan.code.e, n_max_log2),
                                 es_n0, rng)
    return plan, payload, channel


def signal_job(job):
    """Errors of every setting and, when asked, of the floating-point CA-SCL on one frame."""
    level, a, n_max_log2, es_n0, frame, settings, with_float = job
    plan, payload, channel = signal_frame(level, a, n_max_log2, es_n0, frame)
    llrs = recovered_of(plan, channel)
    errors = []
    for setting in settings:
        result = decode_with(plan, llrs, LIST_SIZE, [RNTI], setting)
        errors.append(not (result.detected and np.array_equal(result.payload, payload)))
    if not with_float:
        return errors, None
    exact = coding.rate_recover_float(channel, plan.code)
    detected, decoded, _ = reference.float_scl(exact, plan, LIST_SIZE, [RNTI])
    return errors, not (detected and np.array_equal(decoded, payload))


def cause_job(job):
    """Where one lost frame ends, and which single change decodes it."""
    level, a, n_max_log2, es_n0, frame, setting = job
    plan, payload, channel = signal_frame(level, a, n_max_log2, es_n0, frame)
    llrs = recovered_of(plan, channel)
    exact = coding.rate_recover_float(channel, plan.code)

    def lost(result):
        return not (result.detected and np.array_equal(result.payload, payload))

    def float_lost(crc_fork):
        detected, decoded, _ = reference.float_scl(exact, plan, LIST_SIZE, [RNTI], crc_fork)
        return not (detected and np.array_equal(decoded, payload))

    result = decode_with(plan, llrs, LIST_SIZE, [RNTI], setting)
    end = "ran to the last leaf"
    if result.et_index < plan.n:
        end = f"ended at leaf {result.et_index}"
        if plan.leaf_kind[result.et_index] == planner.CRC:
            end += f" (CRC bit p_{plan.leaf_index[result.et_index]})"
    changes = {
        "limit off": decode_with(plan, llrs, LIST_SIZE, [RNTI], None),
        "gate 0": decode_with(plan, llrs, LIST_SIZE, [RNTI],
                              Setting(setting.base_factor, setting.slope_factor, 0)),
    }
    outcome = [f"{name} {'lost' if lost(other) else 'decoded'}"
               for name, other in changes.items()]
    for name, crc_fork in (("floating point", True), ("floating point with hard CRC bits", False)):
        outcome.append(f"{name} {'lost' if float_lost(crc_fork) else 'decoded'}")
    return f"frame {frame} {end}: " + ", ".join(outcome)


def noise_job(job):
    """Per setting and RNTI count: budgeted cycle fraction, detection and survey weight."""
    level, a, n_max_log2, es_n0, list_size, frame, settings = job
    rng = np.random.default_rng(seed("noise", level, a, n_max_log2, es_n0, frame))
    plan = plan_of(level, a, n_max_log2)
    llrs = recovered_of(plan, stimulus.noise_llrs(plan.code.e, es_n0, rng))
    build = BUILD_OF[list_size]
    out = []
    for setting in settings:
        for rnti in ([RNTI], [RNTI] + EXTRA_RNTIS):
            result = decode_with(plan, llrs, list_size, rnti, setting)
            out.append((budget.cycle_fraction(plan, build, result.et_index), result.detected,
                        survey(plan, llrs, list_size, rnti, setting)))
    return out


def false_job(job):
    """Survey weight per list size, setting and RNTI count of one noise-only candidate."""
    level, a, es_n0, frame, list_sizes, settings = job
    rng = np.random.default_rng(seed("false", level, a, es_n0, frame))
    plan = plan_of(level, a)
    llrs = recovered_of(plan, stimulus.noise_llrs(plan.code.e, es_n0, rng))
    return [survey(plan, llrs, list_size, rnti, setting, seed("thin", level, a, es_n0, frame))
            for list_size in list_sizes for setting in settings
            for rnti in ([RNTI], [RNTI] + EXTRA_RNTIS)]


def clean_job(job):
    level, a, frame, setting = job
    rng = np.random.default_rng(seed("clean", level, a, frame))
    plan = plan_of(level, a, 10)
    payload = rng.integers(0, 2, a)
    bits = coding.dci_encode(payload, RNTI, plan.code.e, 10)
    llrs = coding.rate_recover(stimulus.ingest(np.where(bits == 0, 31, -31)), plan.code)
    result = decode_with(plan, llrs, LIST_SIZE, [RNTI], setting)
    return plan.n, result.detected and np.array_equal(result.payload, payload)


# DECODERS OF THE SIGNAL PARTS
WIDE = 1 << 20  # saturation that no experiment reaches
ENTRY_8_BIT = 127


class Fixed(NamedTuple):
    """Fixed-point model at a setting (None for LIMIT_ENABLE clear), with its arithmetic."""

    setting: Setting = None
    stage_max: int = decoder.INT_MAX
    combine_max: int = coding.REC_MAX
    entry_max: int = coding.CHAN_MAX
    scale: float = SCALE

    def label(self):
        name = "limit off" if self.setting is None else str(tuple(self.setting))
        if self.stage_max != decoder.INT_MAX:
            name += f", stage {'wide' if self.stage_max == WIDE else self.stage_max}"
        if self.combine_max != coding.REC_MAX:
            name += f", combining {'wide' if self.combine_max == WIDE else self.combine_max}"
        if self.entry_max != coding.CHAN_MAX:
            name += f", entry {self.entry_max}"
        if self.scale != SCALE:
            name += f", {self.scale:g} stream units per LLR"
        return f"fixed {name}"


class LeafRules(NamedTuple):
    """Floating-point decoder with the product's rule on the integer LLRs of the core."""

    entry_max: int = coding.CHAN_MAX

    def label(self):
        return f"leaf rules on integer LLRs, entry {self.entry_max}, combining wide"


class Float(NamedTuple):
    """Floating-point references on exact LLRs: CA-SCL, or the product's CRC-bit rule."""

    hard_crc: bool = False

    def label(self):
        return "float hard CRC bits" if self.hard_crc else "float CA-SCL"


RECOMMENDED_FIXED = Fixed(RECOMMENDED)
LIMIT_OFF = Fixed()
CA_SCL = Float()
HARD_CRC = Float(True)
GAP_DECODERS = (RECOMMENDED_FIXED, LIMIT_OFF, CA_SCL, HARD_CRC)
ARITHMETIC = (Fixed(stage_max=255), Fixed(stage_max=WIDE), Fixed(stage_max=WIDE, combine_max=WIDE),
              LeafRules(), LeafRules(ENTRY_8_BIT), Fixed(scale=2 * SCALE))


def run_decoder(spec, plan, channel, rnti):
    """Outcome (detected, payload) of one decoder on one received frame."""
    if isinstance(spec, Float):
        exact = coding.rate_recover_float(channel, plan.code)
        if spec.hard_crc:
            result = float_list.decode(plan, exact, LIST_SIZE, rnti)
            return result.detected, result.payload
        detected, payload, _ = reference.float_scl(exact, plan, LIST_SIZE, rnti)
        return detected, payload
    scale = spec.scale if isinstance(spec, Fixed) else SCALE
    entry = np.clip(stimulus.quantize(channel, scale), -spec.entry_max, spec.entry_max)
    if isinstance(spec, LeafRules):
        llrs = coding.rate_recover(entry, plan.code, WIDE)
        result = float_list.decode(plan, llrs.astype(np.float64), LIST_SIZE, rnti)
        return result.detected, result.payload
    llrs = coding.rate_recover(entry, plan.code, spec.combine_max)
    limit = None if spec.setting is None else spec.setting.limit
    gate = 0 if spec.setting is None else spec.setting.gate_factor
    result = decoder.decode(plan, llrs, LIST_SIZE, rnti, limit=limit, gate_factor=gate,
                            stage_max=spec.stage_max)
    return result.detected, result.payload


def point_job(job):
    """Frame errors of the given decoders on one frame."""
    level, es_n0, frame, specs = job
    plan, payload, channel = signal_frame(level, PAYLOAD_BITS, 9, es_n0, frame)
    errors = []
    for spec in specs:
        detected, decoded = run_decoder(spec, plan, channel, [RNTI])
        errors.append(not (detected and np.array_equal(decoded, payload)))
    return errors


def run_point(pool, level, es_n0, frames, specs, cache_dir):
    """Frame errors of every decoder at one point, each frame decoded once per tree."""
    path = Path(cache_dir) / f"al{level}_a{PAYLOAD_BITS}_{es_n0:+.2f}.pkl"
    cache = pickle.loads(path.read_bytes()) if path.exists() else {}
    jobs = []
    for frame in range(frames):
        missing = tuple(spec for spec in specs if frame not in cache.get(spec, {}))
        if missing:
            jobs.append((level, es_n0, frame, missing))
    for job, errors in zip(jobs, pool.imap(point_job, jobs, chunksize=4)):
        for spec, error in zip(job[3], errors):
            cache.setdefault(spec, {})[job[2]] = error
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(pickle.dumps(cache))
    return {spec: np.array([cache[spec][frame] for frame in range(frames)]) for spec in specs}


def crossing(grid, rates):
    """Es/N0 where the BLER first falls through the target, interpolated in log BLER."""
    for k in range(len(grid) - 1):
        high, low = rates[k], rates[k + 1]
        if high >= TARGET_BLER > low:
            if low == 0:
                return grid[k + 1]
            t = (np.log10(high) - np.log10(TARGET_BLER)) / (np.log10(high) - np.log10(low))
            return grid[k] + t * (grid[k + 1] - grid[k])
    return float("nan")


def describe(value, grid, rates):
    if np.isfinite(value):
        return f"{value:+.2f} dB"
    if rates[0] < TARGET_BLER:
        return f"below {grid[0]:+.2f} dB"
    return f"above {grid[-1]:+.2f} dB"


# PARTS
def run_gap(pool, specs, frames, levels, log, cache_dir):
    """Crossings of BLER 1e-2 and the gaps to both floating-point references, N = 512, K = 64."""
    out = {}
    for level in levels:
        grid = [CROSSING[level] + step for step in GAP_STEPS]
        rates = {spec: [] for spec in specs}
        for es_n0 in grid:
            errors = run_point(pool, level, es_n0, frames, specs, cache_dir)
            for spec in specs:
                rates[spec].append(float(errors[spec].mean()))
            log(f"gap AL{level} {es_n0:+.2f} dB, {frames} frames: " + ", ".join(
                f"{spec.label()} {int(errors[spec].sum())}" for spec in specs))
        crossings = {spec: crossing(grid, rates[spec]) for spec in specs}
        for spec in specs:
            log(f"gap AL{level} {spec.label()}: BLER " + " ".join(
                f"{100 * rate:.2f}" for rate in rates[spec]) + " %, crossing "
                + describe(crossings[spec], grid, rates[spec]))
        for spec in specs:
            if isinstance(spec, Float):
                continue
            for reference_spec in (CA_SCL, HARD_CRC):
                if reference_spec not in specs:
                    continue
                gap = crossings[spec] - crossings[reference_spec]
                out[(level, spec, reference_spec)] = gap
                if np.isfinite(gap):
                    shown = f"{gap:.2f} dB"
                elif np.isfinite(crossings[reference_spec]):
                    shown = f"more than {grid[-1] - crossings[reference_spec]:.2f} dB"
                else:
                    shown = "not measured, the reference does not cross on the grid"
                log(f"gap AL{level} {spec.label()} against {reference_spec.label()}: {shown} "
                    "(target at most 0.30)")
        if CA_SCL in specs and HARD_CRC in specs:
            log(f"gap AL{level} float hard CRC bits against float CA-SCL: "
                f"{crossings[HARD_CRC] - crossings[CA_SCL]:.2f} dB")
    return out


def run_floor(pool, specs, frames, levels, log, cache_dir, causes=False):
    """Fixed-point BLER at the crossing and above against each reference 0.3 dB lower.

    With causes, every frame that the first decoder loses is decoded again on the same noise
    with the limit off (which also clears the gate), with GATE_FACTOR 0, and by the
    floating-point CA-SCL, once as usual and once with the hard CRC rule of the fixed-point
    decoder.
    """
    misses = []
    fixed_specs = [spec for spec in specs if not isinstance(spec, Float)]
    reference_specs = [spec for spec in specs if isinstance(spec, Float)]
    for level in levels:
        for step in FLOOR_STEPS:
            es_n0 = CROSSING[level] + step
            below = es_n0 - FLOOR_MARGIN
            fixed = run_point(pool, level, es_n0, frames, fixed_specs, cache_dir)
            exact = run_point(pool, level, below, frames, reference_specs, cache_dir)
            for spec in fixed_specs:
                for reference_spec in reference_specs:
                    if fixed[spec].sum() > exact[reference_spec].sum():
                        misses.append((level, es_n0, spec, reference_spec))
            log(f"floor AL{level} {es_n0:+.2f} dB, {frames} frames, errors: " + ", ".join(
                f"{spec.label()} {int(fixed[spec].sum())}" for spec in fixed_specs)
                + f", at {below:+.2f} dB " + ", ".join(
                f"{spec.label()} {int(exact[spec].sum())}" for spec in reference_specs))
            if causes and fixed_specs and isinstance(fixed_specs[0].setting, Setting):
                lost = [(level, PAYLOAD_BITS, 9, es_n0, frame, fixed_specs[0].setting)
                        for frame in np.flatnonzero(fixed[fixed_specs[0]])]
                for line in pool.map(cause_job, lost):
                    log(f"floor AL{level} {es_n0:+.2f} dB lost {line}")
    for spec in fixed_specs:
        for reference_spec in reference_specs:
            points = [f"AL{level} {es_n0:+.2f}" for level, es_n0, fixed_spec, other in misses
                      if fixed_spec == spec and other == reference_spec]
            log(f"floor {spec.label()} against {reference_spec.label()} 0.3 dB lower: "
                f"{len(points)} points above" + (f" ({', '.join(points)})" if points else ""))
    return misses


def neighbour_job(job):
    """Detections of a DCI scrambled by the listed RNTI with RNTI bit 15 - (j - 8) flipped."""
    level, es_n0, j, frame, specs = job
    rng = np.random.default_rng(seed("neighbour", level, es_n0, j, frame))
    plan = plan_of(level)
    payload = rng.integers(0, 2, PAYLOAD_BITS)
    sent = RNTI ^ (1 << (15 - (j - 8)))
    channel = stimulus.qpsk_awgn(coding.dci_encode(payload, sent, plan.code.e, 9), es_n0, rng)
    return [run_decoder(spec, plan, channel, [RNTI])[0] for spec in specs]


def run_neighbour(pool, specs, frames, levels, log):
    """Rate at which an unlisted RNTI one bit from the listed one is reported as the listed."""
    table = {}
    for level in levels:
        for step in NEIGHBOUR_STEPS:
            es_n0 = CROSSING[level] + step
            jobs = [(level, es_n0, j, frame, specs) for j in range(8, 24)
                    for frame in range(frames)]
            counts = np.array(pool.map(neighbour_job, jobs, chunksize=8)).reshape(
                16, frames, len(specs)).sum(axis=1)
            for k, spec in enumerate(specs):
                table[(level, step, spec)] = counts[:, k]
                log(f"neighbour AL{level} {es_n0:+.2f} dB, {frames} frames a bit, {spec.label()}, "
                    f"reported of p_8 .. p_23: " + " ".join(str(int(c)) for c in counts[:, k])
                    + f", rate {counts[:, k].sum() / (16 * frames):.2e}")
    return table


def run_noise(pool, settings, frames, levels, points, list_sizes, log):
    """Noise-only candidates: mean budgeted cycles, detections and false-detection estimate."""
    table = {}
    for list_size in list_sizes:
        build = BUILD_OF[list_size]
        conditions = [(level, a, n_max_log2, es_n0) for level in levels for a in sizes_of(level)
                      for n_max_log2 in N_MAX_OF[build] for es_n0 in points
                      if n_max_log2 == 9 or plan_of(level, a, 10).n == 1024]
        for level, a, n_max_log2, es_n0 in conditions:
            jobs = [(level, a, n_max_log2, es_n0, list_size, frame, settings)
                    for frame in range(frames)]
            rows = pool.map(noise_job, jobs, chunksize=4)
            n = plan_of(level, a, n_max_log2).n
            for k in range(len(settings)):
                for r, rntis in enumerate((1, 4)):
                    cells = [row[2 * k + r] for row in rows]
                    table[(list_size, level, a, n, es_n0, k, rntis)] = dict(
                        cycles=float(np.mean([c[0] for c in cells])),
                        detections=int(sum(c[1] for c in cells)),
                        estimate=float(np.mean([c[2] for c in cells])))
            log(f"noise L={list_size} AL{level} A={a} N={n} {es_n0:+.2f} dB, {frames} "
                "candidates: cycles 1/4 RNTIs " + ", ".join(
                    f"{table[(list_size, level, a, n, es_n0, k, 1)]['cycles']:.3f}/"
                    f"{table[(list_size, level, a, n, es_n0, k, 4)]['cycles']:.3f}"
                    for k in range(len(settings))))
    return table


def noise_summary(table, settings, log):
    for k in range(len(settings)):
        for list_size in sorted({key[0] for key in table}):
            cells = {key: value for key, value in table.items()
                     if key[0] == list_size and key[5] == k}
            worst = max(cells.items(), key=lambda item: item[1]["cycles"])
            over = sum(value["cycles"] > 0.60 for value in cells.values())
            log(f"setting {k} L={list_size}: worst noise-only cycles {worst[1]['cycles']:.3f} at "
                f"AL{worst[0][1]} A={worst[0][2]} N={worst[0][3]} {worst[0][4]:+.2f} dB "
                f"{worst[0][6]} RNTI(s), {over} of {len(cells)} cells above 0.60")
            for rntis in (1, 4):
                per = [value for key, value in cells.items() if key[6] == rntis]
                estimate = max(value["estimate"] for value in per)
                mean = float(np.mean([value["estimate"] for value in per]))
                log(f"setting {k} L={list_size} {rntis} RNTI(s): false-detection estimate mean "
                    f"{mean:.2e}, highest cell {estimate:.2e}, floating-point CA-SCL at L = 8 "
                    f"{float_weight(8, rntis):.2e}, detections counted "
                    f"{sum(value['detections'] for value in per)}")


def run_false(pool, settings, frames, levels, list_sizes, log):
    """False-detection estimate of every setting against the first, candidates paired."""
    cells = [(level, a) for level in levels for a in sizes_of(level)]
    shape = (len(list_sizes), len(settings), 2)
    weights = {}
    for level, a in cells:
        jobs = [(level, a, CROSSING[level], frame, list_sizes, settings)
                for frame in range(frames)]
        rows = np.array(pool.map(false_job, jobs, chunksize=8)).reshape((frames,) + shape)
        weights[(level, a)] = rows
        log(f"false AL{level} A={a} N={plan_of(level, a).n} {CROSSING[level]:+.2f} dB, "
            f"{frames} candidates, mean 1/4 RNTIs per L and setting: " + ", ".join(
                f"L={list_size} {k} {rows[:, i, k, 0].mean():.2e}/{rows[:, i, k, 1].mean():.2e}"
                for i, list_size in enumerate(list_sizes) for k in range(len(settings))))

    # bootstrap over candidates, the same draw for every setting
    rng = np.random.default_rng(seed("bootstrap"))
    draws = [np.arange(frames)] + [rng.integers(0, frames, frames) for _ in range(BOOTSTRAP)]
    table = {}
    for i, list_size in enumerate(list_sizes):
        for r, rntis in enumerate((1, 4)):
            for group in [[cell] for cell in cells] + [cells]:
                means = np.array([np.mean([weights[cell][draw, i, :, r].mean(axis=0)
                                           for cell in group], axis=0) for draw in draws])
                spread = means[1:].std(axis=0)
                if len(group) > 1:
                    name, bound = "mean over cells", ""
                else:
                    level, a = group[0]
                    name = f"AL{level} A={a}"
                    bound = f", tail bound {tail_bound(list_size, rntis, a, level):.2e}"
                for k in range(1, len(settings)):
                    with np.errstate(divide="ignore", invalid="ignore"):
                        ratios = means[:, k] / means[:, 0]
                    low, high = np.percentile(ratios[1:], [5, 95])
                    table[(list_size, rntis, name, k)] = (means[0, 0], means[0, k], ratios[0],
                                                          low, high)
                    log(f"false L={list_size} {rntis} RNTI(s) {name}: setting 0 "
                        f"{means[0, 0]:.2e} (+-{spread[0]:.1e}), setting {k} {means[0, k]:.2e} "
                        f"(+-{spread[k]:.1e}), ratio {ratios[0]:.2f} (5 to 95 % {low:.2f} to "
                        f"{high:.2f}){bound}, floating point "
                        f"{float_weight(list_size, rntis):.2e}")
    return table


def run_clean(pool, settings, frames, log):
    ok = True
    for setting in settings:
        for level in (8, 16):
            for a in (84, 140):
                jobs = [(level, a, frame, setting) for frame in range(frames)]
                results = pool.map(clean_job, jobs)
                found = sum(detected for _, detected in results)
                ok &= found == frames
                log(f"clean N={results[0][0]} AL{level} A={a} {tuple(setting)}: {found} of "
                    f"{frames} detected")
    return ok


def commit():
    try:
        return subprocess.run(["git", "-C", str(REPO), "describe", "--always", "--dirty"],
                              capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts", default="gap,floor,neighbour,noise,false,clean")
    parser.add_argument("--frames", type=int, default=2000, help="frames a point, gap part")
    parser.add_argument("--arithmetic", action="store_true",
                        help="add the arithmetic experiments to the gap part")
    parser.add_argument("--floor-frames", type=int, default=10000)
    parser.add_argument("--floor-causes", action="store_true",
                        help="decode each lost frame of the floor part again, one change at a time")
    parser.add_argument("--neighbour-frames", type=int, default=500, help="frames a CRC bit")
    parser.add_argument("--noise-frames", type=int, default=500)
    parser.add_argument("--false-frames", type=int, default=2000, help="candidates a cell")
    parser.add_argument("--false-levels", default="4")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--levels", default="1,2,4,8,16")
    parser.add_argument("--cache", default=str(CACHE), help="frame outcomes kept between parts")
    args = parser.parse_args()
    parts = args.parts.split(",")
    levels = [int(level) for level in args.levels.split(",") if level]
    settings = [RECOMMENDED]
    start = time.time()
    print(f"tree {commit()}, parts {args.parts}, levels {args.levels}, {args.workers} workers",
          flush=True)
    print(f"recommended BASE_FACTOR {RECOMMENDED.base_factor}, SLOPE_FACTOR "
          f"{RECOMMENDED.slope_factor}, GATE_FACTOR {RECOMMENDED.gate_factor}, LLR scale "
          f"{SCALE}", flush=True)

    def log(text):
        print(f"[{time.time() - start:6.0f} s] {text}", flush=True)

    with Pool(args.workers) as pool:
        if "gap" in parts:
            specs = GAP_DECODERS + (ARITHMETIC if args.arithmetic else ())
            run_gap(pool, specs, args.frames, levels, log, args.cache)
        if "floor" in parts:
            run_floor(pool, GAP_DECODERS, args.floor_frames, levels, log, args.cache,
                      args.floor_causes)
        if "neighbour" in parts:
            run_neighbour(pool, (RECOMMENDED_FIXED, CA_SCL, HARD_CRC), args.neighbour_frames,
                          levels, log)
        if "noise" in parts:
            table = run_noise(pool, settings, args.noise_frames, levels, NOISE_POINTS, (8, 4), log)
            noise_summary(table, settings, log)
        if "false" in parts:
            false_levels = [int(level) for level in args.false_levels.split(",") if level]
            run_false(pool, [Setting(RECOMMENDED.base_factor, RECOMMENDED.slope_factor, 0),
                             RECOMMENDED], args.false_frames, false_levels, (8, 4, 2), log)
        if "clean" in parts:
            run_clean(pool, settings, 20, log)
    print(f"run time {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
