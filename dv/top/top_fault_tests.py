import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, URGENT, CheckJobsSequence, PostJobsSequence, check_job,
                            find_cores, masked_record, occasion_llrs, ring_mask)
from top_tests import RNTI, TopTest

Candidate = model.blind.Candidate
Region = model.coreset.Region
LIMIT = int(os.environ.get("GSK_TOP_LIMIT", "2000000"))
FILL = bytes([0xA5]) * 64  # result area contents before the job runs
WORDS_PER_SLOT = 8


class FaultTest(TopTest):
    """Base of the fault tests: error log, record fields and core probes."""

    # ERROR LOG
    async def drain_log(self):
        bench = self.bench
        regmap = bench.map
        entries = []
        count = await bench.regs.read_field("ERRLOG_STATUS", "COUNT")
        for _ in range(count):
            word = await bench.regs.read("ERRLOG_CODE")
            info = await bench.regs.read("ERRLOG_INFO")
            entries.append(dict(code=regmap.decode("ERRLOG_CODE", word, "CODE"),
                                source=regmap.decode("ERRLOG_CODE", word, "SOURCE"),
                                ring=regmap.decode("ERRLOG_CODE", word, "RING"),
                                seq_valid=regmap.decode("ERRLOG_CODE", word, "SEQ_VALID"),
                                seq=regmap.decode("ERRLOG_CODE", word, "SEQ"), info=info))
            await bench.regs.write("ERRLOG_POP", 1)
        overflow = await bench.regs.read_field("ERRLOG_STATUS", "OVERFLOW")
        if overflow:
            self.failures.append(("error log", "no overflow", "OVERFLOW set"))
        return entries

    async def wait_log(self, cycles):
        """Polls the error log until it holds an entry; False when none came in time."""
        dut = cocotb.top
        start = self.bench.cycle
        while self.bench.cycle - start < cycles:
            if await self.bench.regs.read_field("ERRLOG_STATUS", "COUNT"):
                return True
            await ClockCycles(dut.clk_i, 4)
        return False

    # RECORDS
    def status(self, name):
        """Model status code of a candidate error, checked against the register header."""
        value = getattr(model.blind, f"STATUS_{name}")
        if self.bench.map.code(name) != value:
            self.failures.append((f"status {name}", f"header code {value:#x}",
                                  f"{self.bench.map.code(name):#x}"))
        return value

    # CORES
    def cores(self):
        cores = find_cores(cocotb.top)
        if len(cores) != self.build.num_cores:
            self.failures.append(("core handles", self.build.num_cores, len(cores)))
        return cores

    async def wait_busy(self, cores, every, cycles=50_000):
        """Waits until every core (or any core) is busy; False when that never happens."""
        dut = cocotb.top
        test = all if every else any
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if cores and test(int(core.busy_o.value) for core in cores):
                await FallingEdge(dut.clk_i)
                return True
        await FallingEdge(dut.clk_i)
        return False

    async def good_traffic(self, setups, region_index, occasion):
        """Two clean jobs that must complete normally and bit-exact, one on each ring of the
        region's mask, or both on its one ring."""
        setup = setups[region_index]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        llrs = occasion_llrs(setup.region, [(cands[0], self.payload(40), RNTI, 6.0, 9),
                                            (cands[1], self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        rings = [ring for ring in (URGENT, NORMAL) if (setup.rings >> ring) & 1]
        if len(rings) == 2:
            jobs = [(URGENT, self.spec(setup, occasion, cands[:1])),
                    (NORMAL, self.spec(setup, occasion, cands[1:]))]
        else:
            jobs = [(rings[0], self.spec(setup, occasion, cands[:1], last_of_occasion=False)),
                    (rings[0], self.spec(setup, occasion, cands[1:]))]
        await self.occasion(jobs, region_index, occasion, llrs)

    async def check_no_extra_records(self, label, cycles=1000):
        """After every expected record has been read, no ring writes another one."""
        await ClockCycles(cocotb.top.clk_i, cycles)
        for index, ring in self.bench.rings.items():
            prod = await self.bench.regs.read("CPL_PROD", ring=index)
            if prod % ring.size != ring.cpl_cons:
                self.failures.append((f"ring {index} {label}", "no further job record",
                                      f"CPL_PROD {prod}, {ring.cpl_cons} read"))

    async def region_occasion(self, region_index, want, label):
        seen = await self.bench.regs.read("OCCASION", region=region_index)
        if seen != want:
            self.failures.append((f"{label}: region {region_index} occasion", want, seen))
        return seen


# CANDIDATE BUFFER ECC
@pyuvm.test()
class test_top_fault_ecc_double_mid_decode(FaultTest):
    """Double-bit error in a CCE written while a candidate decodes: LLR_ERROR, the rest exact.

    Both jobs are flagged LAST_OF_OCCASION, since each ring closes its own part.
    """

    async def body(self):
        bench = self.bench
        code = bench.map.code
        setups = await self.regions({0: Region(24)})
        setup = setups[0]
        cands = [Candidate(0, 4), Candidate(4, 4), Candidate(8, 8)]
        other = [Candidate(16, 8)]
        sent = [(cand, self.payload(40), RNTI, 6.0, 9) for cand in cands + other]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        spec = self.spec(setup, 0, cands)
        beside = self.spec(setup, 0, other)
        spec.predict(llrs, errors={1: {0: self.status("LLR_ERROR")}})
        beside.predict(llrs)
        jobs = [(1, spec), (0, beside)]
        await PostJobsSequence("post", bench, jobs).start()
        await bench.stream(0, 0, llrs, order=range(4))

        # Candidate 0 decodes while CCE 4 is written with two flipped bits.
        cores = self.cores()
        if not await self.wait_busy(cores, every=False):
            self.failures.append(("candidate 0 alone in the buffer", "a core busy", "never"))
        await ClockCycles(cocotb.top.clk_i, 20)
        await bench.regs.write_fields("ECC_INJECT", DOUBLE=1)
        beats = len(bench.llr_beats)
        busy_at_write = []
        watcher = cocotb.start_soon(self._busy_at_beat(cores, beats, busy_at_write))
        await bench.stream(0, 0, llrs, order=range(4, setup.region.cce_count))
        watcher.cancel()
        if not any(busy_at_write):
            self.failures.append(("first beat of CCE 4", "a core busy (mid-decode)",
                                  busy_at_write))

        records = {ring: await bench.collect(ring, 1, LIMIT) for ring in (0, 1)}
        check_job(bench, beside, records[0][0], self.failures)
        check_job(bench, spec, records[1][0], self.failures)
        uncorrectable = await bench.regs.read("CNT_ECC_UNCORRECTABLE")
        if uncorrectable < 1:
            self.failures.append(("double flip", "CNT_ECC_UNCORRECTABLE >= 1", uncorrectable))
        slot = setup.region.base_slot + 4
        words = range(slot * WORDS_PER_SLOT, (slot + 1) * WORDS_PER_SLOT)
        entries = await self.drain_log()
        logged = [e for e in entries if e["code"] == code("ECC_UNCORRECTABLE")]
        if not logged or any(e["info"] not in words or e["source"] != bench.map.value(
                "SOURCE_INGEST") for e in logged) or len(logged) != len(entries):
            self.failures.append(("error log after the double flip",
                                  f"ECC_UNCORRECTABLE from ingest, word {words.start} to "
                                  f"{words.stop - 1}", entries))
        self.figures.update(ecc_uncorrectable=uncorrectable, log=len(entries))
        await self.check_no_extra_records("after the double flip")
        await self.region_occasion(0, 1, "after the occasion")
        await self.good_traffic(setups, 0, 1)

    async def _busy_at_beat(self, cores, index, out):
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if len(self.bench.llr_beats) > index:
                out.append(any(int(core.busy_o.value) for core in cores))
                return


@pyuvm.test()
class test_top_fault_ecc_inject_bit(FaultTest):
    """ECC_INJECT.BIT on a data bit and a check bit (corrected), then a double flip."""

    async def body(self):
        bench = self.bench
        code = bench.map.code
        dut = cocotb.top
        await bench.regs.write_fields("CTRL", SCRUB_ENABLE=0)
        setups = await self.regions({0: Region(8)}, ring_mask(NORMAL))
        setup = setups[0]
        cands = [Candidate(0, 4), Candidate(4, 4)]
        cases = [("data bit 37", "SINGLE", 37), ("check bit 100", "SINGLE", 100),
                 ("BIT 110, no bit", "SINGLE", 110), ("bits 50 and 51", "DOUBLE", 50)]
        for occasion, (label, kind, bit) in enumerate(cases):
            await bench.regs.write_fields("ECC_INJECT", BIT=bit)
            await bench.regs.write_fields("ECC_INJECT", BIT=bit, **{kind: 1})
            await ClockCycles(dut.clk_i, 10)
            pending = await bench.regs.read("ECC_INJECT")
            want = bench.map.encode("ECC_INJECT", BIT=bit, **{kind: 1})
            if pending != want:
                self.failures.append((f"{label}: ECC_INJECT before any word is written",
                                      hex(want), hex(pending)))
            corrected = await bench.regs.read("CNT_ECC_CORRECTED")
            uncorrectable = await bench.regs.read("CNT_ECC_UNCORRECTABLE")
            sent = [(cand, self.payload(40), RNTI, 6.0, 9) for cand in cands]
            llrs = occasion_llrs(setup.region, sent, self.rng)
            spec = self.spec(setup, occasion, cands)
            spec.predict(llrs, errors={0: {0: self.status("LLR_ERROR")}} if kind == "DOUBLE"
                         else None)
            await PostJobsSequence("post", bench, [(1, spec)]).start()
            await bench.stream(0, occasion, llrs)
            done = await bench.regs.read("ECC_INJECT")
            if done != bench.map.encode("ECC_INJECT", BIT=bit):
                self.failures.append((f"{label}: ECC_INJECT after the stream",
                                      hex(bench.map.encode("ECC_INJECT", BIT=bit)), hex(done)))
            record = (await bench.collect(1, 1, LIMIT))[0]
            corrected = await bench.regs.read("CNT_ECC_CORRECTED") - corrected
            uncorrectable = await bench.regs.read("CNT_ECC_UNCORRECTABLE") - uncorrectable
            entries = await self.drain_log()
            check_job(bench, spec, record, self.failures)
            if kind == "SINGLE":
                flipped = bit <= 103
                if (corrected >= 1) != flipped or uncorrectable or entries:
                    want = "corrected at least once" if flipped else "no correction"
                    self.failures.append((label, f"{want}, nothing logged",
                                          (corrected, uncorrectable, entries)))
            else:
                words = range(setup.region.base_slot * WORDS_PER_SLOT,
                              (setup.region.base_slot + 1) * WORDS_PER_SLOT)
                if (uncorrectable < 1 or not entries or any(
                        e["code"] != code("ECC_UNCORRECTABLE") or e["info"] not in words
                        for e in entries)):
                    self.failures.append((label, "uncorrectable, logged in CCE 0's slot",
                                          (uncorrectable, entries)))
            self.figures[label] = dict(corrected=corrected, uncorrectable=uncorrectable)
        await bench.regs.write_fields("CTRL", SCRUB_ENABLE=1)
        await self.good_traffic(setups, 0, len(cases))


# STAGE-MEMORY PARITY
@pyuvm.test()
class test_top_fault_parity_retry(FaultTest):
    """One parity error is retried on the other core, a second one gives PARITY_ERROR.

    The region is carried by both rings, so the ring without a job of an occasion closes
    its part with a job that has no candidate.
    """

    async def body(self):
        bench = self.bench
        code = bench.map.code
        recovery = bench.map.value("SOURCE_RECOVERY")
        setups = await self.regions({0: Region(16)})
        setup = setups[0]
        all_cores = (1 << self.build.num_cores) - 1

        # One error on core 0, its retry completes
        cands = [Candidate(0, 4), Candidate(4, 4)]
        llrs = occasion_llrs(setup.region, [(cand, self.payload(40), RNTI, 6.0, 9)
                                            for cand in cands], self.rng)
        spec = self.spec(setup, 0, cands)
        spec.predict(llrs)
        closing = self.closing(setup, 0)
        closing.predict(llrs)
        await bench.stream(0, 0, llrs)
        await bench.regs.write_fields("PARITY_INJECT", ARM=1, CORE_MASK=1)
        jobs = [(NORMAL, spec), (URGENT, closing)]
        await PostJobsSequence("post", bench, jobs).start()
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()
        entries = await self.drain_log()
        want = [dict(code=code("PARITY"), source=recovery, info=0)]
        seen = [{key: e[key] for key in ("code", "source", "info")} for e in entries]
        if seen != want:
            self.failures.append(("one parity error on core 0", want, entries))
        self._check_seq(entries, spec)
        await self._check_disarmed("after the retry")

        # A second error on the retry
        cand = Candidate(8, 8)
        llrs = occasion_llrs(setup.region, [(cand, self.payload(40), RNTI, 6.0, 9)], self.rng)
        spec = self.spec(setup, 1, [cand])
        spec.predict(llrs, errors={0: {0: self.status("PARITY_ERROR")}})
        closing = self.closing(setup, 1)
        closing.predict(llrs)
        await bench.stream(0, 1, llrs)
        await PostJobsSequence("closing", bench, [(NORMAL, closing)]).start()
        await CheckJobsSequence("closing", bench, [(NORMAL, closing)], self.failures,
                                LIMIT).start()
        if self.build.num_cores > 1:
            # Every core takes one flip, so the retry on the other core fails too.
            await bench.regs.write_fields("PARITY_INJECT", ARM=1, CORE_MASK=all_cores)
            await PostJobsSequence("post", bench, [(0, spec)]).start()
        else:
            # The retry runs on the same core, so the second flip is armed once the first
            # error is logged.
            await bench.regs.write_fields("PARITY_INJECT", ARM=1, CORE_MASK=1)
            await PostJobsSequence("post", bench, [(0, spec)]).start()
            if not await self.wait_log(20_000):
                self.failures.append(("first attempt", "parity error logged", "nothing"))
            await self._check_disarmed("after the first attempt")
            await ClockCycles(cocotb.top.clk_i, 40)
            await bench.regs.write_fields("PARITY_INJECT", ARM=1, CORE_MASK=1)
        record = (await bench.collect(0, 1, LIMIT))[0]
        check_job(bench, spec, record, self.failures)
        entries = await self.drain_log()
        seen = sorted(e["info"] for e in entries if e["code"] == code("PARITY")
                      and e["source"] == recovery)
        want = [0, 1] if self.build.num_cores > 1 else [0, 0]
        if seen != want or len(entries) != 2:
            self.failures.append(("parity error on the task and on its retry",
                                  f"PARITY from cores {want}", entries))
        self._check_seq(entries, spec)
        await self._check_disarmed("after the error record")
        await self.check_no_extra_records("after the parity error record")
        await self.region_occasion(0, 2, "after two occasions")
        await self.good_traffic(setups, 0, 2)

    def _check_seq(self, entries, spec):
        for entry in entries:
            if entry["seq_valid"] and (entry["seq"], entry["ring"]) != (spec.seq, spec.ring):
                self.failures.append(("parity log entry", f"ring {spec.ring} seq {spec.seq}",
                                      entry))

    async def _check_disarmed(self, label):
        for _ in range(50):
            if not await self.bench.regs.read_field("PARITY_INJECT", "ARM"):
                return
        self.failures.append((f"PARITY_INJECT {label}", "ARM 0", "ARM 1"))


# WATCHDOG
@pyuvm.test()
class test_top_fault_watchdog(FaultTest):
    """A job past WATCHDOG_LIMIT ends with WATCHDOG; every job gets one record, in order.

    The urgent job closes its ring's part of the occasion and the normal ring's last job
    closes the other part.
    """

    limit = 3000

    async def body(self):
        bench = self.bench
        code = bench.map.code
        recovery = bench.map.value("SOURCE_RECOVERY")
        control = await bench.regs.read("CTRL")
        await bench.regs.write("CTRL", control | bench.map.value("CTRL_WATCHDOG_ENABLE_MASK"))
        await bench.regs.write("WATCHDOG_LIMIT", self.limit)
        setups = await self.regions({0: Region(32)})
        setup = setups[0]
        long_cands = [Candidate(2 * i, 2) for i in range(16)]
        sent = [(Candidate(0, 2), self.payload(24), RNTI, 6.0, 9),
                (Candidate(8, 8), self.payload(40), RNTI, 6.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        slow = self.spec(setup, 0, long_cands, sizes=(24, 40), last_of_occasion=False)
        urgent = self.spec(setup, 0, [Candidate(16, 4)])
        last = self.spec(setup, 0, [Candidate(8, 8)])
        jobs = [(0, urgent), (1, slow), (1, last)]
        for _, spec in jobs:
            spec.predict(llrs)
        await bench.stream(0, 0, llrs)
        await PostJobsSequence("post", bench, jobs).start()

        fired = []
        for ring in (0, 1):
            specs = [spec for r, spec in jobs if r == ring]
            for spec, record in zip(specs, await bench.collect(ring, len(specs), LIMIT)):
                label = f"ring {ring} seq {spec.seq}"
                if record["seq"] != spec.seq or record["status"] not in (0, code("WATCHDOG")):
                    self.failures.append((label, f"seq {spec.seq}, OK or WATCHDOG",
                                          f"seq {record['seq']} status {record['status']:#x}"))
                elif record["status"] == 0:
                    check_job(bench, spec, record, self.failures)
                else:
                    fired.append((ring, spec.seq))
                    self._check_timed_out(label, spec, record, llrs)
        if (1, slow.seq) not in fired:
            self.failures.append(("32 tasks against a limit of 3000 cycles", "WATCHDOG record",
                                  "none"))
        entries = await self.drain_log()
        seen = sorted((e["ring"], e["seq"]) for e in entries if e["code"] == code("WATCHDOG")
                      and e["source"] == recovery and e["seq_valid"])
        if seen != sorted(fired) or len(entries) != len(fired):
            self.failures.append(("WATCHDOG log entries", sorted(fired), entries))
        self.figures["watchdog_records"] = len(fired)
        await self.check_no_extra_records("after the watchdog")
        await self.region_occasion(0, 1, "after the watchdog")
        await self.good_traffic(setups, 0, 1)

    def _check_timed_out(self, label, spec, record, llrs):
        """Every candidate has a record, the model's or TIMEOUT, and the job record counts them.

        Which tasks had resolved when the watchdog fired is not known here, so a candidate
        may read TIMEOUT at any of its payload sizes, as the model decides it.
        """
        job = spec.model_job()
        timeout = self.status("TIMEOUT")
        detected = errors = timed_out = 0
        for index, data in enumerate(self.bench.candidate_records(spec)):
            candidate = spec.candidates[index]
            outcomes = [spec.records[index]] + [
                model.blind.decode_candidate(job, candidate, llrs, {size: timeout})
                for size in range(len(spec.sizes))]
            match = next((outcome for outcome in outcomes if outcome.to_bytes() == (
                data if outcome.status else masked_record(data))), None)
            if match is None:
                self.failures.append((f"{label} candidate {index} {candidate}",
                                      "the model's record or its TIMEOUT record",
                                      "not written" if data == FILL else data.hex()))
                continue
            detected += int(match.detected)
            errors += int(match.status != 0)
            timed_out += int(match.status == timeout)
        self.figures.update(timeout_records=timed_out, detected_records=detected)
        if not timed_out:
            self.failures.append((label, "a candidate withdrawn by the watchdog",
                                  "no TIMEOUT record"))
        want = dict(opcode=spec.opcode, tag=spec.tag, cand_records=len(spec.candidates),
                    detected=detected, cand_errors=errors, failed_writes=0, info=0)
        seen = {key: record[key] for key in want}
        if seen != want:
            self.failures.append((f"{label} WATCHDOG job record", want, seen))


# ENGINE SOFT RESET
@pyuvm.test()
class test_top_fault_engine_reset_busy(FaultTest):
    """Engine reset while every core decodes, a job posted during the sequence runs normally.

    The reset advances the region from occasion 0 to 1 (the counter no longer returns to
    0), so the job posted during the sequence names occasion 1 and its LLRs carry tag 1.
    The urgent ring closes its part of occasion 1 with a job that has no candidate.
    """

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        code = bench.map.code
        setups = await self.regions({0: Region(32)})
        setup = setups[0]
        cands = [Candidate(4 * i, 4) for i in range(8)]
        sent = [(cands[0], self.payload(40), RNTI, 6.0, 9),
                (cands[5], self.payload(40), RNTI, 6.0, 9)]
        llrs = occasion_llrs(setup.region, sent, self.rng)
        jobs = [(0, self.spec(setup, 0, cands[:4], last_of_occasion=False)),
                (1, self.spec(setup, 0, cands[4:], last_of_occasion=False)),
                (1, self.spec(setup, 0, cands, last_of_occasion=False))]
        await bench.stream(0, 0, llrs)
        await PostJobsSequence("post", bench, jobs).start()
        cores = self.cores()
        if not await self.wait_busy(cores, every=True):
            self.failures.append(("jobs on both rings", "every core busy", "never"))
        await ClockCycles(dut.clk_i, 30)

        await bench.regs.write_fields("ENGINE_RESET", START=1)
        ready = []
        watcher = cocotb.start_soon(self._watch_ready(ready))
        late = self.spec(setup, 1, cands[1:3])
        late.predict(llrs)
        closing = self.closing(setup, 1)
        closing.predict(llrs)
        await PostJobsSequence("post", bench, [(1, late)]).start()
        await bench.regs.write_fields("ECC_INJECT", SINGLE=1, BIT=5)
        for _ in range(200):
            if not await bench.regs.read_field("STATUS", "ENGINE_RESET_BUSY"):
                break
        else:
            self.failures.append(("ENGINE_RESET.START", "busy clears", "still busy"))
        watcher.cancel()
        if any(ready):
            self.failures.append(("s_axis_llr_tready during the engine reset", "low",
                                  f"high in {sum(ready)} cycles"))

        for ring in (0, 1):
            specs = [spec for r, spec in jobs if r == ring]
            for spec, record in zip(specs, await bench.collect(ring, len(specs), LIMIT)):
                want = dict(seq=spec.seq, tag=spec.tag, status=code("ENGINE_RESET"))
                seen = {key: record[key] for key in want}
                if seen != want:
                    self.failures.append((f"ring {ring} seq {spec.seq} decoding at the reset",
                                          want, seen))
        await self.check_no_extra_records("after the engine reset", cycles=100)
        await self.region_occasion(0, 1, "after the engine reset")
        await bench.wait_buffer_init()

        # A request made during the sequence waits for the first stream word after it.
        pending = await bench.regs.read_field("ECC_INJECT", "SINGLE")
        await bench.stream(0, 1, llrs)
        taken = await bench.regs.read_field("ECC_INJECT", "SINGLE")
        if (pending, taken) != (1, 0):
            self.failures.append(("ECC_INJECT.SINGLE written during the engine reset",
                                  "1 after the zero fill, 0 after the stream", (pending, taken)))
        await PostJobsSequence("closing", bench, [(0, closing)]).start()
        await CheckJobsSequence("check", bench, [(1, late), (0, closing)], self.failures,
                                LIMIT).start()
        await self.region_occasion(0, 2, "after the job posted during the reset")
        await self.good_traffic(setups, 0, 2)

    async def _watch_ready(self, out):
        dut = cocotb.top
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            out.append(int(dut.s_axis_llr_tready.value))


# REGION RELEASE
@pyuvm.test()
class test_top_fault_release_race(FaultTest):
    """A job accepted while the occasion's last job resolves is counted and decoded."""

    async def body(self):
        bench = self.bench
        setups = await self.regions({0: Region(8), 1: Region(32, base_slot=8)},
                                    ring_mask(NORMAL))
        short = [Candidate(0, 4)]
        held = [Candidate(4, 4)]
        long_cands = [Candidate(2 * i, 2) for i in range(16)]
        llrs0 = occasion_llrs(setups[0].region, [(short[0], self.payload(40), RNTI, 6.0, 9),
                                                 (held[0], self.payload(40), RNTI, 6.0, 9)],
                              self.rng)
        llrs1 = occasion_llrs(setups[1].region, [(long_cands[3], self.payload(40), RNTI, 6.0,
                                                  9)], self.rng)
        first = self.spec(setups[0], 0, short)
        busy = self.spec(setups[1], 0, long_cands)
        late = self.spec(setups[0], 0, held, last_of_occasion=False)
        for spec, llrs in ((first, llrs0), (busy, llrs1), (late, llrs0)):
            spec.predict(llrs)
        await bench.stream(0, 0, llrs0)
        await bench.stream(1, 0, llrs1)

        # Two active jobs keep the third in the host when the flagged job resolves.
        jobs = [(1, first), (1, busy), (1, late)]
        await PostJobsSequence("post", bench, jobs).start()
        for _ in range(2000):
            if await bench.regs.read("DESC_CONS", ring=1) == bench.rings[1].prod:
                break
        accepted_before = await bench.regs.read("CPL_PROD", ring=1) == 0
        if not accepted_before:
            self.failures.append(("third job", "accepted before the flagged job's record",
                                  "after"))
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()
        await self.check_no_extra_records("after the three jobs")
        await self.region_occasion(0, 1, "after the late job")
        await self.region_occasion(1, 1, "after the busy job")
        await self.good_traffic(setups, 0, 1)
