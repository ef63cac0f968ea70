import os
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import check_job, occasion_llrs
from top_tests import RNTI, TopTest, recommended, recommended_mixed

Candidate = model.blind.Candidate
Region = model.coreset.Region
LIMIT = int(os.environ.get("GSK_TOP_LIMIT", "2000000"))
TIGHT = dict(threshold=150, threshold_ramp=0)  # stops every candidate far from its own values
LOOSE = dict(threshold=model.THRESHOLD_OFF, threshold_ramp=0)
SEARCH_SEEDS = 400
AL8_ES_N0 = -7.0  # near the AL8 crossing

# Only with every bit of these values is the limit near 1,000 at leaf 127 of N = 512
WIDE_THRESHOLD = 0x1503E8
WIDE_RAMP = 0xE000


def profile_kwargs(low, high, high_level):
    return dict(threshold=low["threshold"], threshold_ramp=low["threshold_ramp"],
                threshold_high=high["threshold"], threshold_ramp_high=high["threshold_ramp"],
                high_level=high_level)


class ProfileTest(TopTest):
    """Checks that the stimulus can show a wrong profile or a field cut short."""

    def require_contrast(self, label, spec, cce_llrs, candidates):
        """The stimulus must tell the profiles apart: some candidate's record differs."""
        for cand in candidates:
            index = spec.candidates.index(cand)
            other = spec.predict_other(cand, cce_llrs)
            if other.to_bytes() != spec.records[index].to_bytes():
                return
        self.failures.append((label, "a record that differs between the two profiles",
                              "every record equal, the stimulus cannot show the profile"))

    def require_cut_contrast(self, label, spec, cce_llrs, **cut):
        """A field cut short must change some record, or the job cannot show its upper bits."""
        job = replace(spec.model_job(), **cut)
        for cand, record in zip(spec.candidates, spec.records):
            if model.blind.decode_candidate(job, cand, cce_llrs).to_bytes() != record.to_bytes():
                return
        self.failures.append((label, f"a record that differs with {cut}",
                              "every record equal, the stimulus cannot show the upper bits"))


# PER-LEVEL PROFILES
@pyuvm.test()
class test_top_level_profiles(ProfileTest):
    """A mixed AL4 and AL8 blind set at the recommended values, and HIGH_LEVEL at its limits."""

    async def body(self):
        setup = (await self.regions({0: Region(32)}))[0]
        al4, al8 = model.bler_setting(4), model.bler_setting(8)
        sent = [(Candidate(0, 8), self.payload(40), RNTI, AL8_ES_N0, 9),
                (Candidate(16, 4), self.payload(40), RNTI, -3.5, 9),
                (Candidate(24, 4), self.payload(40), RNTI, 2.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng, noise_es_n0=al4["es_n0_db"])

        # Mixed blind set at the recommended values
        mixed_cands = [Candidate(4 * i, 4) for i in range(8)] + [Candidate(8 * i, 8)
                                                                 for i in range(4)]
        mixed = self.spec(setup, 0, mixed_cands, last_of_occasion=False, **recommended_mixed())

        # HIGH_LEVEL 0 with words 12 and 13 set
        ignored = self.spec(setup, 0, [Candidate(8, 4), Candidate(16, 4), Candidate(8, 8)],
                            last_of_occasion=False, threshold=al4["threshold"],
                            threshold_ramp=al4["threshold_ramp"], crc_gate=al4["crc_gate"],
                            threshold_high=TIGHT["threshold"], threshold_ramp_high=40)

        # HIGH_LEVEL 1, 4 at AL4 and 16 above AL8
        every = self.spec(setup, 0, [Candidate(18, 2), Candidate(16, 4), Candidate(8, 8)],
                          last_of_occasion=False,
                          **dict(profile_kwargs(TIGHT, al4, 1), crc_gate=al4["crc_gate"]))
        at_level = self.spec(setup, 0, [Candidate(16, 2), Candidate(18, 2), Candidate(16, 4),
                                        Candidate(20, 4)], last_of_occasion=False,
                             **dict(profile_kwargs(al4, TIGHT, 4), crc_gate=al4["crc_gate"]))
        below = self.spec(setup, 0, [Candidate(0, 8), Candidate(24, 8), Candidate(16, 16)],
                          last_of_occasion=False,
                          **dict(profile_kwargs(al8, LOOSE, 16), crc_gate=al8["crc_gate"]))

        # Upper bits of THRESHOLD_HIGH and THRESHOLD_RAMP_HIGH
        wide_ramp = self.spec(setup, 0, [Candidate(16, 16)], last_of_occasion=False,
                              threshold=3000, crc_gate=al8["crc_gate"], high_level=16,
                              threshold_high=3000, threshold_ramp_high=0x100)
        wide_threshold = self.spec(setup, 0, [Candidate(16, 16)], threshold=3000,
                                   threshold_ramp=0x100, crc_gate=al8["crc_gate"],
                                   high_level=16, threshold_high=WIDE_THRESHOLD,
                                   threshold_ramp_high=WIDE_RAMP)
        jobs = [(1, mixed), (0, ignored), (0, every), (1, at_level), (0, below), (1, wide_ramp),
                (1, wide_threshold)]
        await self.occasion(jobs, 0, 0, llrs)

        # Each side of every boundary must show its profile
        self.require_contrast("HIGH_LEVEL 0", ignored, llrs, ignored.candidates)
        self.require_contrast("HIGH_LEVEL 1", every, llrs, every.candidates)
        for label, spec, level in (("mixed job", mixed, 8), ("HIGH_LEVEL 4", at_level, 4),
                                   ("HIGH_LEVEL 16", below, 16)):
            for high in (False, True):
                side = [c for c in spec.candidates if (c.aggregation >= level) == high]
                self.require_contrast(f"{label}, {'at or above' if high else 'below'} AL{level}",
                                      spec, llrs, side)
        for label, spec in (("wide ramp", wide_ramp), ("wide threshold", wide_threshold)):
            self.require_contrast(label, spec, llrs, spec.candidates)
        self.require_cut_contrast("THRESHOLD_RAMP_HIGH 0x100", wide_ramp, llrs,
                                  threshold_ramp_high=0)
        for bits in (16, 20):
            self.require_cut_contrast(f"THRESHOLD_HIGH {WIDE_THRESHOLD:#x}", wide_threshold, llrs,
                                      threshold_high=WIDE_THRESHOLD & ((1 << bits) - 1))
        detected = [int(r.detected) for r in mixed.records]
        self.figures.update(mixed_detected=sum(detected),
                            mixed_et_index=[int(r.et_index) for r in mixed.records])
        if not mixed.records[mixed_cands.index(Candidate(0, 8))].detected:
            self.failures.append((f"AL8 PDCCH at {AL8_ES_N0} dB", "detected by the model",
                                  "not detected, the stimulus needs another Es/N0"))


# CRC_GATE AND HIGH_LEVEL CHECKS, L = 1
@pyuvm.test()
class test_top_termination_checks(ProfileTest):
    """BAD_TERMINATION cases, each followed by a good job; CRC_GATE 127; L = 1 at CRC_GATE 8."""

    async def body(self):
        bench = self.bench
        bad = "BAD_TERMINATION"
        setup = (await self.regions({0: Region(16)}))[0]
        cands = [Candidate(4 * i, 4) for i in range(4)]
        llrs, gated = self.list1_occasion(setup.region, cands)
        al4 = recommended(4)

        # Rejections, each with a good job behind it on the same ring
        cases = [
            ("CRC_GATE 128", dict(crc_gate=128), bad, 7),
            ("CRC_GATE 255", dict(crc_gate=255), bad, 7),
            ("HIGH_LEVEL 3", dict(high_level=3, threshold_high=560), bad, 13),
            ("HIGH_LEVEL 32", dict(high_level=32, threshold_high=560), bad, 13),
            ("CRC_GATE 200 and HIGH_LEVEL 5", dict(crc_gate=200, high_level=5), bad, 7),
            ("HIGH_LEVEL 3 with AGG_LEVEL 3 in the table", dict(high_level=3, table_level=3),
             bad, 13),
            ("CRC_GATE 128 with LIST_SIZE 3", dict(crc_gate=128, list_size=3),
             "BAD_LIST_SIZE", 2),
        ]
        list1 = dict(al4, crc_gate=8, list_size=1)
        goods = [self.spec(setup, 0, [cand], last_of_occasion=False, **list1) for cand in gated]
        goods += [self.spec(setup, 0, cands, last_of_occasion=False, **dict(al4, crc_gate=127)),
                  self.spec(setup, 0, cands, last_of_occasion=False, **recommended_mixed()),
                  self.spec(setup, 0, cands, last_of_occasion=False, **list1),
                  self.spec(setup, 0, cands[2:], **recommended_mixed(high_level=2))]
        assert len(goods) == len(cases)

        sequence = []
        table_probe = None
        for (label, fields, status, word), good in zip(cases, goods):
            fields = dict(fields)
            level = fields.pop("table_level", None)
            table = [Candidate(0, 4), Candidate(0, level)] if level else [Candidate(0, 4)]
            spec = self.spec(setup, 0, table, last_of_occasion=False, **fields)
            rejection = spec.reject(self.build)
            if rejection is None or (rejection.name, rejection.info) != (status, word):
                self.failures.append((label, f"model rejects with {status}, word {word}",
                                      f"model gives {rejection}"))
            spec.info_mask = 0xFF
            spec.label = label
            if level:
                table_probe = spec
            sequence += [spec, good]

        for spec in goods:
            spec.predict(llrs)
        for spec in sequence:
            bench.place_decode(spec)
            if spec is table_probe:
                bench.ram.fail_reads(spec.table_addr, 16, times=1)
            bench.post(1, spec)
        await bench.doorbell(1)
        cocotb.start_soon(bench.stream(0, 0, llrs))
        records = await bench.collect(1, len(sequence), LIMIT)
        for spec, record in zip(sequence, records):
            before = len(self.failures)
            check_job(bench, spec, record, self.failures)
            if len(self.failures) > before and getattr(spec, "label", None):
                stimulus, expected, seen = self.failures[-1]
                self.failures[-1] = (f"{spec.label}: {stimulus}", expected, seen)
        remaining = [fault[2] for fault in bench.ram.read_faults
                     if table_probe and fault[0] == table_probe.table_addr]
        if remaining != [1]:
            self.failures.append(("BAD_TERMINATION with a bad table", "table never read",
                                  f"SLVERR left armed {remaining}"))
        for fault in bench.ram.read_faults:
            fault[2] = 0
        await ClockCycles(cocotb.top.clk_i, 100)
        prod = await bench.regs.read("CPL_PROD", ring=1)
        if prod % bench.rings[1].size != bench.rings[1].cpl_cons:
            self.failures.append(("ring 1 after the sequence", "no extra record",
                                  f"CPL_PROD {prod}"))
        self.figures.update(l1_frames=[c.start_cce for c in gated], jobs=len(sequence))

    def list1_occasion(self, region, cands):
        """CCE LLRs where the L = 1 path of three candidates mismatches a CRC bit below gate 8.

        Each candidate's PDCCH is drawn from fixed seeds until the model's L = 1 trace shows
        a mismatch with abs(lambda) below 8. A decoder that applied the gate at L = 1 would
        take the expected bit there and go on.
        """
        cce_llrs = occasion_llrs(region, [], self.rng)
        rule = recommended(4)
        gated = []
        seed = 0
        for cand in cands[:3]:
            while seed < SEARCH_SEEDS:
                rng = np.random.default_rng(seed)
                seed += 1
                trial = {cce: values.copy() for cce, values in cce_llrs.items()}
                place_pdcch(region, cand, rng, trial)
                channel = model.blind.candidate_llrs(region, cand, trial)
                plan = model.dci_plan(40, cand.e)
                _, events, _ = model.crc_trace(plan, model.recover(channel, plan), 1, [RNTI],
                                               threshold=rule["threshold"],
                                               threshold_ramp=rule["threshold_ramp"])
                if any(e["mismatch"] and e["magnitude"] < 8 for e in events):
                    cce_llrs = trial
                    gated.append(cand)
                    break
        if len(gated) < 3:
            raise RuntimeError(f"only {len(gated)} L = 1 frames with a CRC mismatch below "
                               f"gate 8 in {SEARCH_SEEDS} seeds")
        return cce_llrs, gated


def place_pdcch(region, cand, rng, cce_llrs, es_n0=-5.0):
    """A random PDCCH on the candidate's CCEs of cce_llrs at the given Es/N0."""
    payload = rng.integers(0, 2, 40)
    bits = model.stimulus.dci_encode(payload, RNTI, cand.e, 9)
    llrs8 = model.stimulus.quantize(model.stimulus.qpsk_awgn(bits, es_n0, rng))
    model.stimulus.candidate_streams(region, cand.start_cce, cand.aggregation, llrs8, cce_llrs)
