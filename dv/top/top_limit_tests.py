from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, URGENT, check_job, decode_descriptor, occasion_llrs,
                            ring_mask)
from top_tests import LIMIT, RNTI, TopTest, recommended

Candidate = model.blind.Candidate
Region = model.coreset.Region

# Transmitted PDCCHs a little above each level's crossing, on CCEs that do not overlap
MIXED_SENT = [(Candidate(0, 8), -5.5), (Candidate(8, 4), -2.5), (Candidate(12, 2), 1.0),
              (Candidate(14, 1), 5.0), (Candidate(16, 16), -8.0)]
MIXED_CANDIDATES = ([Candidate(c, 1) for c in (14, 15, 3, 20)]
                    + [Candidate(c, 2) for c in (12, 2, 18, 24)]
                    + [Candidate(c, 4) for c in (8, 4, 20, 28)]
                    + [Candidate(c, 8) for c in (0, 8, 24)]
                    + [Candidate(c, 16) for c in (16, 0)])

# Reserved bits of the decode descriptor, all set by the reserved-bits job
RESERVED_WORD3 = 0x00FE0000
RESERVED_WORDS = (7, 12, 13)


class LimitTest(TopTest):
    """Checks that a stimulus shows the limit or the gate at all."""

    def require_contrast(self, label, spec, cce_llrs, **other):
        """Some record must change when the job's limit fields change as given."""
        job = replace(spec.model_job(), **other)
        for cand, record in zip(spec.candidates, spec.records):
            if model.blind.decode_candidate(job, cand, cce_llrs).to_bytes() != record.to_bytes():
                return
        self.failures.append((label, f"a record that differs with {other}",
                              "every record equal, the stimulus cannot show the field"))

    def require_detected(self, spec, cand):
        record = spec.records[spec.candidates.index(cand)]
        if not record.detected:
            self.failures.append((f"PDCCH at {cand}", "detected by the model",
                                  "not detected, the stimulus needs another Es/N0"))


# MIXED LEVELS
@pyuvm.test()
class test_top_limit_mixed_levels(LimitTest):
    """One blind set over AL1 to AL16 at the recommended setting, with PDCCHs near each level's
    crossing and noise elsewhere."""

    async def body(self):
        setup = (await self.regions({0: Region(32)}, ring_mask(NORMAL)))[0]
        sent = [(cand, self.payload(40), RNTI, es_n0, 9) for cand, es_n0 in MIXED_SENT]
        llrs = occasion_llrs(setup.region, sent, self.rng, noise_es_n0=-4.25)
        spec = self.spec(setup, 0, MIXED_CANDIDATES, **recommended())
        await self.occasion([(1, spec)], 0, 0, llrs)
        for cand, _ in MIXED_SENT:
            self.require_detected(spec, cand)
        self.require_contrast("mixed levels", spec, llrs, limit_enable=False)
        self.figures.update(detected=[int(r.detected) for r in spec.records],
                            et_index=[int(r.et_index) for r in spec.records])


# N = 1,024
@pyuvm.test()
class test_top_limit_n1024_clean(LimitTest):
    """Clean AL16 codewords at N = 1,024 (n_max 10, A = 140 and 100) at the recommended
    setting."""

    async def body(self):
        setup = (await self.regions({0: Region(32)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 16), Candidate(16, 16)]
        sent = [(cands[0], self.payload(140), RNTI, 30.0, 10),
                (cands[1], self.payload(100), RNTI, 30.0, 10)]
        for a, cand in ((140, cands[0]), (100, cands[1])):
            n = model.dci_plan(a, cand.e, 10).n
            if n != 1024:
                self.failures.append((f"A={a} AL16 n_max 10", "N=1,024", f"N={n}"))
        llrs = occasion_llrs(setup.region, sent, self.rng)
        spec = self.spec(setup, 0, cands, sizes=(140, 100), n_max_log2=10, **recommended())
        await self.occasion([(0, spec)], 0, 0, llrs)
        for cand in cands:
            self.require_detected(spec, cand)
        self.figures["size_index"] = [int(r.size_index) for r in spec.records]


# WORD 3
@pyuvm.test()
class test_top_limit_word3_ends(LimitTest):
    """Every end of BASE_FACTOR, SLOPE_FACTOR and GATE_FACTOR with LIMIT_ENABLE 0 and 1, at L
    and at L = 1, and the reserved bits set: every job is accepted and decoded as the model
    says."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(16)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 8)]
        sent = [(cands[0], self.payload(40), RNTI, -2.5, 9),
                (cands[2], self.payload(40), RNTI, -5.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng, noise_es_n0=-4.25)
        # the ring holds 15 jobs, so GATE_FACTOR takes its ends along the diagonal
        ends = []
        for enable in (1, 0):
            for base in (0, 255):
                for slope in (0, 255):
                    ends.append(dict(limit_enable=enable, base_factor=base, slope_factor=slope,
                                     gate_factor=255 if base == slope else 0))
        specs = [self.spec(setup, 0, cands, last_of_occasion=False, **fields) for fields in ends]
        specs += [self.spec(setup, 0, cands, last_of_occasion=False, list_size=1,
                            **dict(ends[0], gate_factor=255)),
                  self.spec(setup, 0, cands, last_of_occasion=False, list_size=1,
                            **dict(ends[-1], limit_enable=1))]
        reserved = self.spec(setup, 0, cands, **recommended())
        specs.append(reserved)

        for spec in specs:
            spec.predict(llrs)
            spec.label = (f"LIMIT_ENABLE {spec.limit_enable} BASE {spec.base_factor} SLOPE "
                          f"{spec.slope_factor} GATE {spec.gate_factor} L {spec.list_size}")
            bench.place_decode(spec)
            descriptor = None
            if spec is reserved:
                spec.label += ", reserved bits set"
                descriptor = self.with_reserved(decode_descriptor(bench.map, spec))
            bench.post(0, spec, descriptor)
        await bench.doorbell(0)
        cocotb.start_soon(bench.stream(0, 0, llrs))
        records = await bench.collect(0, len(specs), LIMIT)
        for spec, record in zip(specs, records):
            before = len(self.failures)
            check_job(bench, spec, record, self.failures)
            for index in range(before, len(self.failures)):
                stimulus, expected, seen = self.failures[index]
                self.failures[index] = (f"{spec.label}: {stimulus}", expected, seen)

        # the stimulus must show each factor and the gate
        tight, _, _, wide = specs[:4]
        self.require_contrast("factors (0, 0)", tight, llrs, limit_enable=False)
        self.require_contrast("SLOPE_FACTOR 255", tight, llrs, slope_factor=255)
        self.require_contrast("BASE_FACTOR 255", tight, llrs, base_factor=255)
        self.require_contrast("GATE_FACTOR 255", wide, llrs, gate_factor=0)
        single = specs[len(ends)]
        self.require_contrast("L = 1 against L", single, llrs, list_size=self.build.num_paths)
        await ClockCycles(cocotb.top.clk_i, 100)
        prod = await bench.regs.read("CPL_PROD", ring=0)
        if prod % bench.rings[0].size != bench.rings[0].cpl_cons:
            self.failures.append(("ring 0 after the word 3 jobs", "no extra record",
                                  f"CPL_PROD {prod}"))
        self.figures["jobs"] = len(specs)

    @staticmethod
    def with_reserved(descriptor):
        words = [int.from_bytes(descriptor[4 * i:4 * i + 4], "little") for i in range(16)]
        words[3] |= RESERVED_WORD3
        for index in RESERVED_WORDS:
            words[index] = 0xFFFFFFFF
        return b"".join(w.to_bytes(4, "little") for w in words)


# LLR SCALE
@pyuvm.test()
class test_top_limit_llr_scale(LimitTest):
    """The same candidates with every stream LLR halved in the next occasion: each record as
    the model says, which follows the scale except for saturation and rounding."""

    async def body(self):
        setup = (await self.regions({0: Region(16)}, ring_mask(URGENT)))[0]
        cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 8), Candidate(0, 8)]
        sent = [(cands[0], self.payload(40), RNTI, -3.0, 9),
                (cands[2], self.payload(40), RNTI, -6.0, 9)]
        full = occasion_llrs(setup.region, sent, self.rng, noise_es_n0=-4.25)
        halved = {cce: np.fix(np.asarray(values) / 2).astype(np.int64)
                  for cce, values in full.items()}
        specs = []
        for occasion, llrs in enumerate((full, halved)):
            spec = self.spec(setup, occasion, cands, **recommended())
            await self.occasion([(0, spec)], 0, occasion, llrs)
            specs.append(spec)
        same = [a.detected == b.detected and list(a.payload) == list(b.payload)
                for a, b in zip(*(spec.records for spec in specs))]
        self.figures.update(model_same_outcome=same,
                            et_index=[[int(r.et_index) for r in spec.records] for spec in specs])
        self.require_detected(specs[0], cands[0])
