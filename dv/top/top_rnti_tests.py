import numpy as np
import pyuvm

from gsk_tb import model
from gsk_tb.top_env import URGENT, clean_llrs, ring_mask
from top_tests import TopTest, recommended

Candidate = model.blind.Candidate
Region = model.coreset.Region
RNTI_BITS = 16
MAGNITUDES = (3, 9, 20, 31, 100)  # 8-bit stream values, 100 saturates to 31 on ingest
SENT_SIZE = 40


def place(levels):
    """Candidates at the given levels, each at the lowest free CCE that is a multiple of
    its level."""
    out = []
    free = 0
    for level in levels:
        start = -(-free // level) * level
        out.append(Candidate(start, level))
        free = start + level
    return out


# ONE-BIT RNTI NEIGHBOURS
class NeighbourTest(TopTest):
    """Noiseless DCIs scrambled with a one-bit neighbour b = a ^ (1 << k) of a listed RNTI a,
    for every k from 0 to 15, next to controls scrambled with listed RNTIs.

    Every neighbour must read not detected, every control detected with its own payload and
    RNTI index, and every record must equal the model's bit for bit.
    """

    rntis = ()
    sizes = (SENT_SIZE,)
    region = Region(64)
    levels = (1, 2, 4)
    control_level = 4
    settings = {}

    def listed(self):
        return list(self.rntis)

    def neighbours(self, listed):
        """(listed index, k) of every neighbour, k from 0 to 15 spread over the list."""
        return [(k % len(listed), k) for k in range(RNTI_BITS)]

    async def body(self):
        listed = self.listed()
        neighbours = self.neighbours(listed)
        if sorted(k for _, k in neighbours) != list(range(RNTI_BITS)):
            raise ValueError("the neighbours do not cover every scrambled CRC bit")

        levels = [self.levels[i % len(self.levels)] for i in range(len(neighbours))]
        levels += [self.control_level] * len(listed)
        candidates = place(levels)
        if candidates[-1].start_cce + candidates[-1].aggregation > self.region.cce_count:
            raise ValueError("the candidates do not fit the region")

        # Stimulus
        sent = []
        for (index, k), cand in zip(neighbours, candidates):
            rnti = listed[index] ^ (1 << k)
            if rnti in listed:
                raise ValueError(f"neighbour {rnti:#06x} of {listed[index]:#06x} is listed")
            sent.append(dict(kind="neighbour", cand=cand, rnti=rnti, listed=index, k=k))
        for index, cand in enumerate(candidates[len(neighbours):]):
            sent.append(dict(kind="control", cand=cand, rnti=listed[index], listed=index))
        for item in sent:
            item["payload"] = self.payload(SENT_SIZE)
            item["magnitude"] = int(self.rng.choice(MAGNITUDES))

        # py3gpp's chain is exact only for repetition at N = 2^n_max, which AL8 gives
        for item in sent:
            if item["cand"].aggregation < 8:
                continue
            ours = model.stimulus.dci_encode(item["payload"], item["rnti"], item["cand"].e)
            theirs = model.stimulus.py3gpp_dci_encode(item["payload"], item["rnti"],
                                                      item["cand"].e)
            if not np.array_equal(np.asarray(ours), np.asarray(theirs)):
                raise ValueError(f"model and py3gpp codewords differ for RNTI "
                                 f"{item['rnti']:#06x}")

        setup = (await self.regions({0: self.region}, ring_mask(URGENT)))[0]
        llrs = clean_llrs(self.region, [(item["cand"], item["payload"], item["rnti"],
                                         item["magnitude"], 9) for item in sent])
        spec = self.spec(setup, 0, candidates, sizes=self.sizes, rnti=listed, **self.settings)
        await self.occasion([(URGENT, spec)], 0, 0, llrs)

        # Outcome of each candidate
        seen = self.bench.candidate_records(spec)
        for item, want, got in zip(sent, spec.records, seen):
            label = (f"{item['kind']} {item['cand']} RNTI {item['rnti']:#06x} magnitude "
                     f"{item['magnitude']}")
            if item["kind"] == "neighbour":
                label += f" (listed {listed[item['listed']]:#06x} bit {item['k']})"
            detected = bool(got[1] & 1)  # word 0 bit 8
            if item["kind"] == "neighbour":
                if want.detected:
                    self.failures.append((label, "model reports not detected",
                                          f"model detected RNTI index {want.rnti_index}"))
                if detected:
                    self.failures.append((label, "DETECTED clear", got[:16].hex()))
            else:
                payload = np.asarray(item["payload"], dtype=np.int8)
                if not (want.detected and want.rnti_index == item["listed"]
                        and np.array_equal(np.asarray(want.payload, dtype=np.int8), payload)):
                    self.failures.append((label, "model detects the sent payload and RNTI",
                                          f"detected {want.detected} RNTI index "
                                          f"{want.rnti_index}"))
                if not detected:
                    self.failures.append((label, "DETECTED set", got[:16].hex()))

        self.figures.update(rntis=[f"{rnti:#06x}" for rnti in listed],
                            neighbours=len(neighbours), controls=len(listed),
                            et_index=[int(record.et_index) for record in spec.records])


@pyuvm.test()
class test_top_rnti_neighbours_one(NeighbourTest):
    """One listed RNTI drawn from the test's seed, LIMIT_ENABLE 0, one payload size, AL1 to
    AL4 candidates in a one-symbol region."""

    def listed(self):
        return [int(self.rng.integers(0, 1 << RNTI_BITS))]


@pyuvm.test()
class test_top_rnti_neighbours_four(NeighbourTest):
    """Four listed RNTIs (the all-zero and all-one values among them), four neighbours of
    each, the recommended descriptor setting, two payload sizes searched with the sent one
    second, AL1 to AL8 candidates in an interleaved two-symbol region, and one control per
    listed RNTI."""

    rntis = (0x0000, 0xFFFF, 0x4A3C, 0x9153)
    sizes = (24, SENT_SIZE)
    region = Region(60, duration=2, interleaved=True, bundle_size=6, interleaver_size=2,
                    shift_index=3)
    levels = (1, 2, 4, 8, 1, 2, 4)
    control_level = 2

    @property
    def settings(self):
        return recommended()
