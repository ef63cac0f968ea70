import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from gsk_tb import model
from gsk_tb.stream_port import BEATS_PER_CCE, stream_user
from gsk_tb.top_env import BOTH_RINGS, NORMAL, URGENT, ring_mask
from top_ingest_tests import NEWER, VALID_SLOT
from top_occasion_tests import CODES, HANG_WAIT
from top_port_outcome_tests import RACE_CCE, SETTLE, SPARE_CCE, ReleaseRaceTest, clock
from top_stream_tests import LOG_STALE_CCE, SOURCE_INGEST

Candidate = model.blind.Candidate
Region = model.coreset.Region

WITNESS = Candidate(2, 2)  # next occasion's job, waiting in its scheduler slot
LEAD = 12  # cycles from the start of a round to its first aimed access
AFTER = 100  # cycles from the last aimed access to the final REGION_OCCASION read
QUIET = 400  # cycles in which an occasion that must wait is watched
POLL = 50
EARLY = "d - 2"  # sweep entry for a FORCE taken two edges before the doorbell


def counter_after(occasion, steps):
    """REGION_OCCASION read on an edge: the occasion plus the steps on earlier edges."""
    return lambda edge: (occasion + sum(edge > step for step in steps)) & 0xFF


def force_steps(release, write, named_ahead):
    """Edges on which the counter steps when a FORCE taken on edge write names the
    current occasion (named_ahead 0) or the next one (1), and the closing jobs release the
    current occasion on edge release. The FORCE acts when reads on write and write + 1
    both return the occasion it names, and its own edge is write + 1."""
    if not named_ahead:
        return [release] if release <= write else [write + 1]
    return [release, write + 1] if release <= write - 1 else [release]


class EdgeTest(ReleaseRaceTest):
    """Port outcome test whose register accesses are aimed at given edges. A write called
    latency cycles before an edge is taken on it, and a read called read_latency cycles
    before an edge has its AR handshake there. Every access is placed from the trace, and
    one that misses its edge fails the round as a stimulus fault."""

    async def measure_ports(self):
        self.latency = await self.write_latency()
        called = await self.timed_start()
        cycle, _ = await self.trace.read("OCCASION", region=0)
        self.read_latency = cycle - called
        now = await self.timed_start()
        reads = await self.counter_reads(now + self.read_latency + 2, 4)
        gaps = {later - earlier for (earlier, _), (later, _) in zip(reads, reads[1:])}
        if len(gaps) != 1:
            raise ValueError(f"queued REGION_OCCASION reads at uneven edges {reads}")
        self.spacing = gaps.pop()
        self.figures.update(write_latency=self.latency, read_latency=self.read_latency,
                            read_spacing=self.spacing)

    async def wait_until(self, cycle, what):
        now = await self.timed_start()
        if cycle < now:
            raise ValueError(f"{what} called in cycle {now}, after cycle {cycle}")
        if cycle > now:
            await ClockCycles(clock(), cycle - now)

    async def write_at(self, edge, name, value, **where):
        await self.wait_until(edge - self.latency, f"{name} write for edge {edge}")
        taken, _ = await self.trace.write(name, value, **where)
        if taken != edge:
            self.failures.append((f"stimulus: {name} write", f"taken on edge {edge}",
                                  f"edge {taken}"))
        return taken

    async def counter_reads(self, first, count, region=0):
        """count REGION_OCCASION reads queued back to back, the first aimed at edge first;
        returns (edge of the AR handshake, value) of each."""
        await self.wait_until(first - self.read_latency, f"read for edge {first}")
        address = self.bench.map.offset("OCCASION", region=region)
        start = len(self.trace.axil.reads)
        pending = [cocotb.start_soon(self.bench.regs.read("OCCASION", region=region))
                   for _ in range(count)]
        values = [await read for read in pending]
        edges = [cycle for cycle, seen in self.trace.axil.reads[start:] if seen & 0xFFC == address]
        if edges[0] != first:
            self.failures.append(("stimulus: REGION_OCCASION reads", f"first on edge {first}",
                                  f"edge {edges[0]}"))
        return list(zip(edges[:count], values))

    async def grid_reads(self, low, high, through):
        """Reads at the queued spacing covering edges low to high, one of them on edge
        through."""
        first = through - self.spacing * ((through - low + self.spacing - 1) // self.spacing)
        count = (max(high, through) - first) // self.spacing + 1
        return await self.counter_reads(first, count)

    def require_reads(self, label, reads, expected):
        wrong = [(edge, value, expected(edge)) for edge, value in reads
                 if value != expected(edge)]
        if wrong:
            self.failures.append((label, "REGION_OCCASION (edge, value) "
                                  f"{[(edge, expected(edge)) for edge, _ in reads]}",
                                  f"(edge, value, wanted) {wrong}"))
        return not wrong

    async def wait_ring(self, ring, count, label, limit=HANG_WAIT):
        """Reads the ring's records until it has count, without settling the model."""
        end = self.bench.cycle + limit
        while len(self.records[ring]) < count:
            if self.bench.cycle > end:
                raise TimeoutError(f"{label}: {len(self.records[ring])} of {count} records "
                                   f"of ring {ring} after {limit} cycles")
            await self.read_records(ring)
            await ClockCycles(clock(), POLL)
        return self.records[ring][count - 1]

    async def final_counter(self):
        await ClockCycles(clock(), AFTER)
        _, value = await self.trace.read("OCCASION", region=0)
        return value

    def require_covered(self, label, wanted, seen):
        missing = [entry for entry in wanted if entry not in set(seen)]
        if missing:
            self.failures.append((f"{label}: coverage", list(wanted), f"missing {missing}"))


# FORCE AGAINST A RELEASE BY THE CLOSING JOBS
class ForceEdgeTest(EdgeTest):
    """Region 0 on both rings. The normal ring closes each occasion n with a job of one
    candidate and holds its job of n + 1 in a scheduler slot, and the release of n waits for
    the urgent ring's empty closing job. Calibration rounds find the edge of that release,
    d + K for a doorbell taken on edge d, from REGION_OCCASION reads at shifted phases.
    Each sweep round then takes a FORCE on edge w = d + K + relation, naming n or n + 1,
    and reads REGION_OCCASION back to back around it. One more round takes a FORCE of n
    two edges before the doorbell.

    A FORCE acts only when reads on w and w + 1 both return the occasion it names, and it
    releases on w + 1. Every read must return the counter that this rule gives with the
    closing release on d + K, and a read 100 cycles later the final value, so the counter
    steps exactly once for a FORCE of n. The closing job must read OK when its release is
    due by w + 2, STALE_OCCASION when its doorbell is taken after w, and either in
    between. The job of n + 1 must decode as the model says unless a FORCE of n + 1 acted,
    which withdraws it."""

    sweep = (  # (named occasion minus n, w - d - K, read edge minus w)
        (0, EARLY, 1), (0, -3, 1), (0, -2, 0), (0, -1, 1), (0, -1, 0), (0, 0, 0), (0, 0, 1),
        (0, 1, 1), (0, 2, 0), (0, 3, 1), (1, -2, 0), (1, -1, 0), (1, 0, 0), (1, 1, 0),
        (1, 2, 0))

    async def body(self):
        self.setup = (await self.program({0: Region(8)}, BOTH_RINGS))[0]
        await self.measure_ports()
        self.witnesses = {}
        self.rounds = []
        await self.next_witness("start")
        ranges = []
        for phase in range(self.spacing):
            ranges.append(await self.calibrate(phase))
        low = max(start for start, _ in ranges)
        high = min(end for _, end in ranges)
        self.figures.update(release_ranges=ranges)
        if low != high:
            self.failures.append(("stimulus: closing release after its doorbell",
                                  "one edge d + K in every calibration round", ranges))
            return
        self.release_delay = low
        for named_ahead, relation, read_edge in self.sweep:
            if not await self.force_round(named_ahead, relation, read_edge):
                return
        for ahead, name in ((0, "FORCE of n"), (1, "FORCE of n + 1")):
            self.require_covered(name, [r for a, r, _ in self.sweep if a == ahead],
                                 [EARLY if entry["early"] else entry["relation"]
                                  for entry in self.rounds if entry["ahead"] == ahead])
        acting = {edge - entry["write"] for entry in self.rounds
                  if not entry["ahead"] and entry["relation"] < 0 for edge, _ in entry["reads"]}
        self.require_covered("reads around a FORCE of n that acts", [0, 1, 2], acting)
        self.figures.update(release_delay=self.release_delay, rounds=self.rounds)

    async def next_witness(self, label):
        """The normal ring's job of the current occasion m decodes, which closes its part,
        and its job of m + 1 is then left waiting in a scheduler slot."""
        occasion = self.block.regions[0].counter
        if occasion not in self.witnesses:
            self.transmit(self.setup, occasion, [WITNESS])
            self.witnesses[occasion] = self.spec(self.setup, occasion, [WITNESS])
            await self.post_all([(NORMAL, self.witnesses[occasion])])
        cces = range(WITNESS.start_cce, WITNESS.start_cce + WITNESS.aggregation)
        self.send(self.items(0, occasion, cces))
        await self.wait_ring(NORMAL, len(self.posted[NORMAL]), f"{label}: job of occasion "
                             f"{occasion}")
        self.check()
        await self.require_counters(label)
        following = occasion + 1
        self.transmit(self.setup, following, [WITNESS])
        self.witnesses[following] = self.spec(self.setup, following, [WITNESS])
        await self.post_all([(NORMAL, self.witnesses[following])])
        await ClockCycles(clock(), SETTLE)
        return True

    async def closing_round(self, through, low, high, force=None):
        """Posts the urgent closing job of n and takes its doorbell on edge d, with
        REGION_OCCASION read from d + low to d + high, one read on d + through, and
        force (edge offset, named occasion) aimed as well. Returns d, the FORCE edge,
        the reads, the final value and the closing job's status."""
        bench = self.bench
        occasion = self.block.regions[0].counter
        self.post(URGENT, self.closing(self.setup, occasion))
        doorbell = await self.timed_start() + LEAD
        tasks = [cocotb.start_soon(self.write_at(doorbell, "DESC_PROD", bench.rings[URGENT].prod,
                                                 ring=URGENT)),
                 cocotb.start_soon(self.grid_reads(doorbell + low, doorbell + high,
                                                   doorbell + through))]
        if force is not None:
            offset, named = force
            tasks.append(cocotb.start_soon(self.write_at(
                doorbell + offset, "RELEASE",
                bench.map.encode("REGION_RELEASE", FORCE=1, OCCASION=named & 0xFF), region=0)))
        results = [await task for task in tasks]
        final = await self.final_counter()
        record = await self.wait_ring(URGENT, len(self.posted[URGENT]),
                                      f"closing job of occasion {occasion}")
        write = results[2] if force is not None else None
        return results[0], write, results[1], final, record["status"]

    async def calibrate(self, phase):
        occasion = self.block.regions[0].counter
        label = f"calibration {phase}: closing job of occasion {occasion}"
        doorbell, _, reads, final, status = await self.closing_round(4 + phase, 4, 40)
        old = [edge for edge, value in reads if value == occasion & 0xFF]
        new = [edge for edge, value in reads if value == (occasion + 1) & 0xFF]
        if not old or not new or old[-1] > new[0] or len(old) + len(new) != len(reads) \
                or final != (occasion + 1) & 0xFF or status != CODES["OK"]:
            self.failures.append((label, f"one step from {occasion} to {occasion + 1}, job OK",
                                  (reads, final, hex(status))))
            raise ValueError(f"{label}: no release to calibrate against")
        self.block.settle()
        if not await self.next_witness(label):
            raise ValueError(f"{label}: next occasion did not run")
        return old[-1] - doorbell, new[0] - 1 - doorbell

    async def force_round(self, named_ahead, relation, read_edge):
        occasion = self.block.regions[0].counter
        named = occasion + named_ahead
        if relation == EARLY:
            offset = -2
            label = f"FORCE of {named} with occasion {occasion} current, on edge d - 2"
        else:
            offset = self.release_delay + relation
            label = (f"FORCE of {named} with occasion {occasion} current, on edge d + K "
                     f"{relation:+d} (K = {self.release_delay})")
        doorbell, write, reads, final, status = await self.closing_round(
            offset + read_edge, min(self.release_delay, offset) - 6,
            max(self.release_delay, offset) + 8, (offset, named))
        release = doorbell + self.release_delay
        steps = force_steps(release, write, named_ahead)
        expected = counter_after(occasion, steps)
        if not self.require_reads(f"{label}: reads, w = {write}, closing release on "
                                  f"{release}", reads, expected):
            fits = []
            for edge in range(doorbell, write + 40):
                fitted = counter_after(occasion, force_steps(edge, write, named_ahead))
                if all(value == fitted(seen) for seen, value in reads):
                    fits.append(edge)
            self.failures.append((f"{label}: closing release edges that fit the reads",
                                  f"{release}", fits[:3] + (["..."] if len(fits) > 3 else [])))
        if final != expected(write + AFTER):
            self.failures.append((f"{label}: REGION_OCCASION {AFTER} cycles later",
                                  expected(write + AFTER), final))

        if named_ahead or release <= write + 2:
            allowed = [CODES["OK"]]
        elif doorbell > write:
            allowed = [CODES["STALE_OCCASION"]]
        else:
            allowed = [CODES["OK"], CODES["STALE_OCCASION"]]
        if status not in allowed:
            self.failures.append((f"{label}: closing job of {occasion}",
                                  [hex(code) for code in allowed], hex(status)))
            return False
        if status == CODES["STALE_OCCASION"]:
            self.block.force(0, occasion)
        self.block.settle()
        if named_ahead and len(steps) == 2:
            self.block.force(0, named)
        self.rounds.append(dict(ahead=named_ahead, relation=write - release,
                                early=doorbell > write, doorbell=doorbell,
                                write=write, reads=reads, final=final, closing=status))
        return await self.next_witness(label)


@pyuvm.test()
class test_top_release_force_meets_closing_job(ForceEdgeTest):
    pass


# HELD FIRST BEAT AND FORCE
class HeldForceTest(EdgeTest):
    """Region 0 on the urgent ring with a job of n waiting for CCE 6, which is never sent.
    A CCE 3 held at its first beat, of n + 1 (NEWER) or a second copy of n's CCE 3
    (VALID_SLOT), has its first two beats in the slice. FORCE writes naming n - 1 and
    n + 1 are taken first and must be ignored, so the hold and the counter stay. A FORCE of
    n is then taken on edge w, and REGION_OCCASION is read on w + 1 or w + 2.

    The FORCE releases on w + 1, so REGION_OCCASION holds n + 1 from cycle w + 2, and the
    held beat enters the ingest in that cycle with the buffer idle. tready must be low from
    the cycle after the second beat's transfer to cycle w + 2 and high in w + 3, when the
    third beat is transferred, and the rest of the CCE follows at one beat a cycle. The
    waiting job reads WITHDRAWN, the NEWER CCE decodes in a job of n + 1, and the copy is
    stale with its log entry, after which a fresh CCE 3 of n + 1 passes and decodes."""

    kinds = ("newer", "valid_slot", "newer", "valid_slot")

    async def body(self):
        self.setup = (await self.program({0: Region(8)}, ring_mask(URGENT)))[0]
        await self.measure_ports()
        self.outcomes = []
        for index, kind in enumerate(self.kinds):
            if not await self.hold_round(kind, index):
                return
        self.figures.update(rounds=self.outcomes)

    async def hold_round(self, kind, index):
        self.block.settle()
        occasion = self.block.regions[0].counter
        label = f"held {kind} CCE {RACE_CCE}, FORCE of {occasion}"
        await self.post_all([(URGENT, self.spec(self.setup, occasion,
                                                [Candidate(SPARE_CCE, 1)]))])
        await ClockCycles(clock(), SETTLE)
        self.block.settle()
        before = await self.counts()
        if kind == "newer":
            self.transmit(self.setup, occasion + 1, [Candidate(RACE_CCE, 1)])
            items = self.items(0, occasion + 1, [RACE_CCE])
            want = (NEWER, 0, RACE_CCE, (occasion + 1) & 0xF)
        else:
            items = [(0, RACE_CCE, occasion, self.random_llrs()),
                     (0, RACE_CCE, occasion, self.random_llrs())]
            want = (VALID_SLOT, 0, RACE_CCE, occasion & 0xF)
        held = BEATS_PER_CCE * (len(items) - 1)
        start = len(self.bench.llr_beats)
        driven = self.drive(self.beats(items))
        if not await self.wait_hold(want):
            self.failures.append((label, f"STATUS shows the hold {want}",
                                  [self.hold_of(entry) for entry in self.status_reads[-3:]]))
            return False

        # Ignored FORCE writes
        for named in (occasion - 1, occasion + 1):
            await self.force_write(named)
        await ClockCycles(clock(), 10 + index)
        if not await self.wait_hold(want, limit=200):
            self.failures.append((f"{label}: after FORCE of {occasion - 1} and "
                                  f"{occasion + 1}", f"still held {want}",
                                  [self.hold_of(entry) for entry in self.status_reads[-3:]]))
        counter = await self.bench.regs.read("OCCASION", region=0)
        if counter != occasion & 0xFF:
            self.failures.append((f"{label}: after FORCE of {occasion - 1} and "
                                  f"{occasion + 1}", f"REGION_OCCASION {occasion}", counter))
        taken = len(self.bench.llr_beats) - start
        if taken != held + 2:
            self.failures.append((f"{label}: before FORCE of {occasion}",
                                  f"{held + 2} beats transferred", taken))

        write = await self.timed_start() + LEAD
        aim = 1 + index % 2
        tasks = [cocotb.start_soon(self.write_at(
                     write, "RELEASE", self.bench.map.encode(
                         "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=0)),
                 cocotb.start_soon(self.counter_reads(write + aim, 1))]
        write, reads = [await task for task in tasks]
        self.block.force(0, occasion)
        if await driven != len(items) * BEATS_PER_CCE:
            self.failures.append((label, "every beat taken", await self.status()))
            return False
        self.require_reads(f"{label}: w = {write}", reads, counter_after(occasion, [write + 1]))

        cycles = self.transfer_cycles(start)
        second, third = cycles[held + 1], cycles[held + 2]
        ready = self.trace.ready_cycles(write, write + 3)
        if third != write + 3 or ready != [0, 0, 0, 1]:
            self.failures.append((f"{label}: w = {write}", f"third beat on edge {write + 3}, "
                                  f"tready 0, 0, 0, 1 in cycles {write} to {write + 3}",
                                  f"third beat on {third}, tready {ready}"))
        self.require_ready(f"{label}: held", second + 1, write + 2, 0)
        self.require_full_rate(f"{label}: from the third beat", cycles[held + 2:])
        self.outcomes.append(dict(kind=kind, write=write, second=second, third=third,
                                  read=reads))

        after = await self.counts()
        seen = {key: after[key] - before[key] for key in after}
        log = await self.pop_log()
        if kind == "newer":
            want_counts, want_log = dict(malformed=0, stale=0), []
        else:
            want_counts = dict(malformed=0, stale=1)
            want_log = [(LOG_STALE_CCE, SOURCE_INGEST, stream_user(0, RACE_CCE, occasion))]
        if (seen, log) != (want_counts, want_log):
            self.failures.append((f"{label}: counters and log", (want_counts, want_log),
                                  (seen, log)))
        if kind == "newer":
            await self.post_all([(URGENT, self.spec(self.setup, occasion + 1,
                                                    [Candidate(RACE_CCE, 1)]))])
            if not await self.require_done(f"{label}: job of occasion {occasion + 1}"):
                return False
            self.check()
            await self.require_counters(label)
            return True
        return await self.next_occasion(label, occasion + 1)

    async def force_write(self, named):
        await self.trace.write("RELEASE", self.bench.map.encode(
            "REGION_RELEASE", FORCE=1, OCCASION=named & 0xFF), region=0)
        self.block.force(0, named)


@pyuvm.test()
class test_top_release_held_beat_force(HeldForceTest):
    pass


# RING_MASK CLEARED
class RingMaskEdgeTest(EdgeTest):
    """Region 0 on both rings with the urgent ring disabled and holding no job. The normal
    ring closes occasion n, which then waits for the urgent part, and RING_MASK bit 0 is
    cleared on edge w with REGION_OCCASION read back to back around it. The release that
    the cleared bit allows takes effect on w + 2 at the earliest. Nothing else holds it in
    the free rounds, so reads up to w + 2 must return n and later ones n + 1. In the held
    round the normal ring's job of n waits for its CCEs when the bit is cleared, and the
    occasion must stay until they are sent and the job decodes. The bit is set again with
    no job naming the region before the next round."""

    rounds = (("free", 2), ("free", 1), ("held", 2), ("free", 2), ("free", 1))

    async def body(self):
        regs = self.bench.regs
        await regs.write_fields("RING_CTRL", ring=URGENT, ENABLE=0)
        self.block.rings[URGENT].enabled = False
        self.setup = (await self.program({0: Region(8)}, BOTH_RINGS))[0]
        await self.measure_ports()
        self.outcomes = []
        for kind, read_edge in self.rounds:
            if not await self.mask_round(kind, read_edge):
                return
        reads = {edge - entry["write"] for entry in self.outcomes if entry["kind"] == "free"
                 for edge, _ in entry["reads"]}
        self.require_covered("reads around the cleared bit", [1, 2, 3], reads)
        self.figures.update(rounds=self.outcomes)

    async def mask_round(self, kind, read_edge):
        bench = self.bench
        regs = bench.regs
        occasion = self.block.regions[0].counter
        label = f"RING_MASK bit 0 cleared with occasion {occasion} {kind}"
        if kind == "held":
            self.transmit(self.setup, occasion, [WITNESS])
            closing = self.spec(self.setup, occasion, [WITNESS])
        else:
            closing = self.closing(self.setup, occasion)
        await self.post_all([(NORMAL, closing)])
        if kind == "free":
            await self.wait_ring(NORMAL, len(self.posted[NORMAL]), label)
        else:
            await ClockCycles(clock(), SETTLE)
        self.block.settle()
        await self.require_counters(f"{label}: urgent part open")

        write = await self.timed_start() + LEAD
        tasks = [cocotb.start_soon(self.write_at(
                     write, "RINGS", bench.map.encode("REGION_RINGS",
                                                      RING_MASK=ring_mask(NORMAL)), region=0)),
                 cocotb.start_soon(self.grid_reads(write - 3, write + 6, write + read_edge))]
        write, reads = [await task for task in tasks]
        self.block.set_ring_mask(0, ring_mask(NORMAL))
        final = await self.final_counter()
        steps = [write + 2] if kind == "free" else []
        expected = counter_after(occasion, steps)
        self.require_reads(f"{label}: w = {write}", reads, expected)
        if final != expected(write + AFTER):
            self.failures.append((f"{label}: REGION_OCCASION {AFTER} cycles later",
                                  expected(write + AFTER), final))
        self.outcomes.append(dict(kind=kind, write=write, reads=reads, final=final))

        if kind == "held":
            await ClockCycles(clock(), QUIET)
            await self.require_counters(f"{label}: job of {occasion} waiting")
            cces = range(WITNESS.start_cce, WITNESS.start_cce + WITNESS.aggregation)
            self.send(self.items(0, occasion, cces))
        if not await self.require_done(label):
            return False
        self.check()
        await self.require_counters(f"{label}: released")
        await regs.write_fields("RINGS", region=0, RING_MASK=BOTH_RINGS)
        self.block.set_ring_mask(0, BOTH_RINGS)
        return True


@pyuvm.test()
class test_top_release_ring_mask_edge(RingMaskEdgeTest):
    pass


# ABORT AT THE EDGE OF A RELEASE
class AbortEdgeTest(EdgeTest):
    """Region 0 on both rings. The urgent ring closes occasion n with an empty job first,
    and the normal ring's empty closing job then releases n on edge d + K after its
    doorbell on d, K found by calibration rounds as in the FORCE sweep. ABORT of the urgent
    ring is taken on edge a = d + K + offset, and REGION_OCCASION is read around it.

    The abort closes the urgent part of the occasion that REGION_OCCASION holds after edge
    a (the value of a read on a + 1), so n + 1 when a is the edge of the release or later,
    and only n when a is the edge before it or earlier. The normal ring then closes n + 1:
    it must be released exactly when the abort closed it, and when it was, the normal
    ring's closing job of n + 2 must leave n + 2 waiting for the urgent ring. Two more
    rounds take the ABORT two edges before and two edges after a FORCE of n. The urgent
    ring is re-enabled and closes the waiting occasion after each round."""

    offsets = (-2, -1, 0, 1)
    force_offsets = (-2, 2)

    async def body(self):
        self.setup = (await self.program({0: Region(8)}, BOTH_RINGS))[0]
        await self.measure_ports()
        self.outcomes = []
        ranges = [await self.calibrate(phase) for phase in range(self.spacing)]
        low = max(start for start, _ in ranges)
        high = min(end for _, end in ranges)
        self.figures.update(release_ranges=ranges)
        if low != high:
            self.failures.append(("stimulus: closing release after its doorbell",
                                  "one edge d + K in every calibration round", ranges))
            return
        self.release_delay = low
        for offset in self.offsets:
            if not await self.abort_round(offset):
                return
        for offset in self.force_offsets:
            if not await self.abort_round(offset, force=True):
                return
        self.require_covered("ABORT against the closing release",
                             self.offsets, [entry["offset"] for entry in self.outcomes
                                            if not entry["force"]])
        self.figures.update(release_delay=self.release_delay, rounds=self.outcomes)

    async def urgent_closes(self, occasion, label):
        await self.post_all([(URGENT, self.closing(self.setup, occasion))])
        await self.wait_ring(URGENT, len(self.posted[URGENT]), label)
        self.block.settle()

    async def calibrate(self, phase):
        bench = self.bench
        occasion = self.block.regions[0].counter
        label = f"calibration {phase}: closing jobs of occasion {occasion}"
        await self.urgent_closes(occasion, label)
        self.post(NORMAL, self.closing(self.setup, occasion))
        doorbell = await self.timed_start() + LEAD
        tasks = [cocotb.start_soon(self.write_at(doorbell, "DESC_PROD", bench.rings[NORMAL].prod,
                                                 ring=NORMAL)),
                 cocotb.start_soon(self.grid_reads(doorbell + 4, doorbell + 40,
                                                   doorbell + 4 + phase))]
        doorbell, reads = [await task for task in tasks]
        old = [edge for edge, value in reads if value == occasion & 0xFF]
        new = [edge for edge, value in reads if value == (occasion + 1) & 0xFF]
        if not old or not new or old[-1] > new[0] or len(old) + len(new) != len(reads):
            raise ValueError(f"{label}: no single step in {reads}")
        if not await self.require_done(label):
            raise ValueError(f"{label}: records missing")
        self.check()
        await self.require_counters(label)
        return old[-1] - doorbell, new[0] - 1 - doorbell

    async def abort_round(self, offset, force=False):
        bench = self.bench
        regs = bench.regs
        occasion = self.block.regions[0].counter
        cause = "FORCE" if force else "closing release"
        label = f"ABORT {offset:+d} edges from the {cause} of occasion {occasion}"
        abort_word = bench.map.encode("RING_CTRL", ABORT=1)

        start = await self.timed_start() + LEAD
        if force:
            release_write = start + max(0, -offset)
            abort = release_write + offset
            tasks = [cocotb.start_soon(self.write_at(
                         release_write, "RELEASE", bench.map.encode(
                             "REGION_RELEASE", FORCE=1, OCCASION=occasion & 0xFF), region=0)),
                     cocotb.start_soon(self.write_at(abort, "RING_CTRL", abort_word,
                                                     ring=URGENT)),
                     cocotb.start_soon(self.grid_reads(abort - 3, abort + 5, abort + 1))]
            release_write, abort, reads = [await task for task in tasks]
            release = release_write + 1
        else:
            await self.urgent_closes(occasion, label)
            self.post(NORMAL, self.closing(self.setup, occasion))
            doorbell = await self.timed_start() + LEAD
            abort = doorbell + self.release_delay + offset
            tasks = [cocotb.start_soon(self.write_at(
                         doorbell, "DESC_PROD", bench.rings[NORMAL].prod, ring=NORMAL)),
                     cocotb.start_soon(self.write_at(abort, "RING_CTRL", abort_word,
                                                     ring=URGENT)),
                     cocotb.start_soon(self.grid_reads(abort - 3, abort + 5, abort + 1))]
            doorbell, abort, reads = [await task for task in tasks]
            release = doorbell + self.release_delay

        self.require_reads(f"{label}: ABORT on {abort}, release on {release}", reads,
                           counter_after(occasion, [release]))
        closed = occasion + int(release <= abort)
        held = [value for edge, value in reads if edge == abort + 1]
        if held != [closed & 0xFF]:
            self.failures.append((f"{label}: read on edge {abort + 1}", closed & 0xFF, held))

        # The model closes the urgent part of the occasion current after the abort's edge
        if force and release <= abort:
            self.block.force(0, occasion)
            self.block.abort(URGENT)
        elif force:
            self.block.abort(URGENT)
            self.block.force(0, occasion)
        elif release <= abort:
            self.block.settle()
            self.block.abort(URGENT)
        else:
            self.block.abort(URGENT)
        self.block.settle()
        aborted = await self.wait_register(
            lambda: regs.read_field("RING_STATUS", "ABORTED", ring=URGENT), 1, limit=4000,
            step=20)
        if aborted != 1:
            self.failures.append((f"{label}: RING_STATUS.ABORTED", 1, aborted))
            return False
        await self.require_counters(f"{label}: after the abort")

        # The normal ring closes n + 1, and n + 2 when the abort closed n + 1
        for following in range(occasion + 1, closed + 2):
            await self.post_all([(NORMAL, self.closing(self.setup, following))])
            await self.wait_ring(NORMAL, len(self.posted[NORMAL]),
                                 f"{label}: normal closing job of {following}")
            await ClockCycles(clock(), QUIET)
            self.block.settle()
            await self.require_counters(f"{label}: normal ring closed {following}, abort "
                                        f"closed {closed}")
        self.outcomes.append(dict(offset=offset, force=force, abort=abort, release=release,
                                  reads=reads, closed=closed,
                                  counter=self.block.regions[0].counter))

        # The urgent ring comes back and closes the waiting occasion
        await regs.write_fields("RING_CTRL", ring=URGENT, ENABLE=1)
        self.block.enable(URGENT)
        waiting = self.block.regions[0].counter
        await self.post_all([(URGENT, self.closing(self.setup, waiting))])
        if not await self.require_done(f"{label}: urgent ring closes {waiting}"):
            return False
        self.check()
        await self.require_counters(f"{label}: urgent ring closed {waiting}")
        return True


@pyuvm.test()
class test_top_release_abort_edge(AbortEdgeTest):
    pass
