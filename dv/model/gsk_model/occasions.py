from collections import deque
from dataclasses import dataclass, field

NUM_RINGS = 2
NUM_REGIONS = 4
JOBS_PER_RING = 8  # accepted jobs without a written record
SLOTS_PER_RING = 2  # scheduler decode-job slots
OCCASION_BITS = 8
TAG_BITS = 4
ALL_RINGS = (1 << NUM_RINGS) - 1
SHIFT_INDEX_MAX = 274
REG_PER_CCE = 6

# Job and candidate statuses that occasions decide
OK = 0x00
WITHDRAWN = 0x05
BAD_REGION = 0x11
TABLE_CODES = range(0x1E, 0x22)
BAD_RING = 0x23
DESC_READ_ERROR = 0x28
JOB_ABORTED = 0x30
ENGINE_RESET = 0x31
STALE_OCCASION = 0x33

# Job states
POSTED = "posted"
STAGE = "stage"
ACTIVE = "active"
RESOLVED = "resolved"
RECORDED = "recorded"
DROPPED = "dropped"  # resolved by a fatal stop, no record


def older(occasion, counter, bits=OCCASION_BITS):
    """True when a job's occasion is behind the counter: occasion minus counter, modulo
    256, is 128 to 255."""
    return (occasion - counter) % (1 << bits) >= 1 << (bits - 1)


def tag_class(tag, counter):
    """A CCE tag against its region's counter: current, newer or older."""
    distance = (tag - counter) % (1 << TAG_BITS)
    if distance == 0:
        return "current"
    return "newer" if distance < (1 << (TAG_BITS - 1)) else "older"


@dataclass
class Job:
    """A decode job as the occasion rules see it.

    cces holds one tuple of CCE numbers per candidate, and an empty list makes a closing job
    with no candidate. rejection is the lowest failing check that the job decides alone
    (descriptor and table fields), and the model adds the checks that need the region
    registers.
    """

    region: int
    occasion: int
    cces: list
    last: bool = False
    rejection: int = None
    read_error: bool = False
    label: str = ""
    ring: int = None
    seq: int = None
    state: str = POSTED
    status: int = None
    candidates: list = None  # None while pending, else the candidate's status

    def __post_init__(self):
        self.cces = [tuple(c) for c in self.cces]
        self.candidates = [None] * len(self.cces)

    @property
    def counts(self):
        """The job holds its occasion's release: accepted, valid and not yet resolved."""
        return self.state in (STAGE, ACTIVE)


@dataclass
class RegionState:
    base_slot: int = 0
    cce_count: int = 0
    ring_mask: int = 0
    counter: int = 0
    duration: int = 1
    interleaved: bool = False
    bundle_size: int = 6  # REGs, None for an encoding that names no size
    interleaver_size: int = 2
    shift_index: int = 0
    closed: set = field(default_factory=set)  # rings that closed the current occasion

    @property
    def slots(self):
        return set(range(self.base_slot, self.base_slot + self.cce_count))


@dataclass
class RingState:
    index: int
    enabled: bool = True
    posted: deque = field(default_factory=deque)
    accepted: list = field(default_factory=list)  # in ring order, without a record
    stage: Job = None
    active: list = field(default_factory=list)
    next_seq: int = 0
    cpl_space: int = None  # free completion entries, None when the host drains at once
    records: list = field(default_factory=list)  # jobs in record order
    fail_record_seq: int = None
    fatal: bool = False
    aborting: bool = False  # ABORT reads 1, after an abort or a fatal stop


class Block:
    """Occasions, rings and the LLR stream of the block at the level of jobs and CCEs.

    The test drives events (region settings, posted jobs, CCEs, aborts, resets, forced
    releases) and settle() then takes every internal step that can happen, in a fixed or a
    random order, until none can. What is left waiting after settle() waits for good: a
    hang that only REGION_RELEASE.FORCE, an abort or a reset ends.

    Candidates are decoded one by one as soon as their occasion is current and their CCEs
    are valid, so the model says nothing about the order of tasks inside a ring.
    """

    def __init__(self, slot_count, rng=None):
        self.slot_count = slot_count
        self.regions = [RegionState() for _ in range(NUM_REGIONS)]
        self.rings = [RingState(index) for index in range(NUM_RINGS)]
        self.stream = deque()  # (region, cce, tag)
        self.valid_slots = {}  # slot -> region whose CCE set it
        self.stale_cces = []
        self.malformed_cces = []
        self.releases = []  # (region, occasion, cause)
        self.jobs = []
        self.rng = rng

    # REGION REGISTERS
    def set_slots(self, index, base_slot, cce_count):
        """A REGION_SLOTS write, taken as written; returns the region's OVERLAP.

        No valid bit changes. Software releases a region before it moves it.
        """
        region = self.regions[index]
        region.base_slot = base_slot
        region.cce_count = cce_count
        return self.overlap(index)

    def set_map(self, index, duration=1, interleaved=False, bundle_size=6, interleaver_size=2,
                shift_index=0):
        """A REGION_MAP write, with the bundle and interleaver sizes in REGs and bundles."""
        region = self.regions[index]
        region.duration = duration
        region.interleaved = interleaved
        region.bundle_size = bundle_size
        region.interleaver_size = interleaver_size
        region.shift_index = shift_index

    def set_ring_mask(self, index, mask):
        self.regions[index].ring_mask = mask & ALL_RINGS

    def overlap(self, index):
        """OVERLAP: the region shares a slot with a lower-numbered region, whatever else
        is wrong with either."""
        region = self.regions[index]
        if region.cce_count == 0:
            return False
        return any(lower.cce_count and lower.slots & region.slots
                   for lower in self.regions[:index])

    def region_legal(self, index):
        region = self.regions[index]
        if not (0 < region.cce_count and region.base_slot + region.cce_count <= self.slot_count
                and not self.overlap(index)):
            return False
        if region.duration not in (1, 2, 3) or region.shift_index > SHIFT_INDEX_MAX:
            return False
        if not region.interleaved:
            return True
        bundles = (3, 6) if region.duration == 3 else (2, 6)
        if region.bundle_size not in bundles or region.interleaver_size not in (2, 3, 6):
            return False
        return REG_PER_CCE * region.cce_count % (region.bundle_size * region.interleaver_size) == 0

    def valid_cces(self, index):
        """CCEs of the region whose slots are valid."""
        region = self.regions[index]
        return {slot - region.base_slot for slot in self.valid_slots if slot in region.slots}

    def _clear_slots(self, index):
        """A release clears the slots that the region's own CCEs set, wherever it lies now."""
        self.valid_slots = {slot: owner for slot, owner in self.valid_slots.items()
                            if owner != index}

    # HOST EVENTS
    def post(self, ring_index, job):
        ring = self.rings[ring_index]
        job.ring = ring_index
        ring.posted.append(job)
        self.jobs.append(job)
        return job

    def abort(self, ring_index):
        """RING_CTRL.ABORT: accepted jobs end JOB_ABORTED and the ring's part of every
        current occasion of its regions is closed."""
        ring = self.rings[ring_index]
        for job in list(ring.accepted):
            if job.state in (STAGE, ACTIVE, RESOLVED):
                self._end(job, JOB_ABORTED)
        ring.stage = None
        ring.active = []
        ring.enabled = False
        ring.aborting = True
        self._close_ring(ring_index)

    def enable(self, ring_index):
        ring = self.rings[ring_index]
        if ring.aborting:
            return
        ring.enabled = True
        ring.fatal = False

    def fail_record_write(self, ring_index, seq):
        """The job record of this sequence number gets an error response."""
        self.rings[ring_index].fail_record_seq = seq

    def consume(self, ring_index):
        """The host reads every record from now on, so the completion ring never fills."""
        self.rings[ring_index].cpl_space = None

    def set_cpl_space(self, ring_index, space):
        self.rings[ring_index].cpl_space = space

    def engine_reset(self):
        """ENGINE_RESET.START: accepted jobs end ENGINE_RESET and every region advances."""
        for ring in self.rings:
            for job in list(ring.accepted):
                if job.state in (STAGE, ACTIVE, RESOLVED):
                    self._end(job, ENGINE_RESET)
            ring.stage = None
            ring.active = []
        for index in range(NUM_REGIONS):
            self._advance(index, "engine reset")
        self.valid_slots = {}

    def force(self, index, occasion):
        """REGION_RELEASE with FORCE: the occasion is released at once if it is the current
        one, and the write is ignored otherwise."""
        if occasion % (1 << OCCASION_BITS) == self.regions[index].counter:
            self._release(index, "force")

    # LLR STREAM
    def send(self, region, cce, tag):
        self.stream.append((region, cce, tag % (1 << TAG_BITS)))

    # SETTLE
    def settle(self, rng=None, limit=100_000):
        """Takes internal steps until none can be taken; returns the number taken."""
        rng = rng or self.rng
        taken = 0
        while taken < limit:
            steps = self._steps()
            if not steps:
                return taken
            step = rng.choice(steps) if rng else steps[0]
            step()
            taken += 1
        raise RuntimeError("occasion model did not settle")

    def waiting(self):
        """What still waits: jobs without an outcome, and the CCEs left in the stream."""
        jobs = [job for job in self.jobs if job.state not in (RECORDED, DROPPED)]
        return jobs, list(self.stream)

    def hung(self):
        jobs, cces = self.waiting()
        return bool(jobs or cces)

    def _steps(self):
        steps = []
        if self.stream:
            region, cce, tag = self.stream[0]
            if self._cce_moves(region, cce, tag):
                steps.append(self._ingest)
        for ring in self.rings:
            if self._can_fetch(ring):
                steps.append(lambda ring=ring: self._fetch(ring))
            if ring.stage is not None and len(ring.active) < SLOTS_PER_RING:
                steps.append(lambda ring=ring: self._take(ring))
            for job in ring.active:
                region = self.regions[job.region]
                if job.occasion != region.counter or self.overlap(job.region):
                    continue
                for index, cces in enumerate(job.cces):
                    if job.candidates[index] is None and self._cces_valid(job.region, cces):
                        steps.append(lambda job=job, index=index: self._decode(job, index))
                if all(status is not None for status in job.candidates):
                    steps.append(lambda job=job: self._resolve(job, OK))
            if self._can_write(ring):
                steps.append(lambda ring=ring: self._write_record(ring))
            if ring.aborting and not ring.accepted:
                steps.append(lambda ring=ring: self._abort_end(ring))
        for index in range(NUM_REGIONS):
            if self._release_due(index):
                steps.append(lambda index=index: self._release(index, "jobs"))
        return steps

    # STREAM STEPS
    def _malformed(self, region_index, cce):
        return cce >= self.regions[region_index].cce_count or not self.region_legal(region_index)

    def _cce_moves(self, region_index, cce, tag):
        region = self.regions[region_index]
        if self._malformed(region_index, cce):
            return True
        kind = tag_class(tag, region.counter)
        if kind == "newer":
            return False
        if kind == "current" and region.base_slot + cce in self.valid_slots:
            return False
        return True

    def _ingest(self):
        region_index, cce, tag = self.stream.popleft()
        region = self.regions[region_index]
        if self._malformed(region_index, cce):
            self.malformed_cces.append((region_index, cce, tag))
        elif tag_class(tag, region.counter) == "older":
            self.stale_cces.append((region_index, cce, tag))
        else:
            self.valid_slots[region.base_slot + cce] = region_index

    def _cces_valid(self, region_index, cces):
        return set(cces) <= self.valid_cces(region_index)

    # RING STEPS
    def _can_fetch(self, ring):
        return (ring.enabled and ring.posted and ring.stage is None
                and len(ring.accepted) < JOBS_PER_RING)

    def _fetch(self, ring):
        job = ring.posted.popleft()
        job.seq = ring.next_seq
        ring.next_seq = (ring.next_seq + 1) % (1 << 16)
        ring.accepted.append(job)
        if job.read_error:
            job.state = RESOLVED
            job.status = DESC_READ_ERROR
            job.candidates = []
            return
        code = self._validate(ring.index, job)
        if code is not None:
            job.state = RESOLVED
            job.status = code
            job.candidates = []
            return
        job.state = STAGE
        ring.stage = job

    def _validate(self, ring_index, job):
        """Lowest failing descriptor check, region and ring mask included; the table's
        checks count only when the descriptor passes."""
        table = job.rejection in TABLE_CODES
        codes = [] if job.rejection is None or table else [job.rejection]
        if not self.region_legal(job.region):
            codes.append(BAD_REGION)
        if not (self.regions[job.region].ring_mask >> ring_index) & 1:
            codes.append(BAD_RING)
        if codes:
            return min(codes)
        return job.rejection

    def _take(self, ring):
        job = ring.stage
        ring.stage = None
        region = self.regions[job.region]
        if older(job.occasion, region.counter):
            self._end(job, STALE_OCCASION)
            return
        job.state = ACTIVE
        ring.active.append(job)

    def _decode(self, job, index):
        job.candidates[index] = OK

    def _resolve(self, job, status):
        ring = self.rings[job.ring]
        if job in ring.active:
            ring.active.remove(job)
        job.state = RESOLVED
        job.status = status
        region = self.regions[job.region]
        if job.last and job.occasion == region.counter:
            region.closed.add(job.ring)

    def _end(self, job, status):
        """Resolves a job without decoding the rest of its candidates."""
        ring = self.rings[job.ring]
        if job in ring.active:
            ring.active.remove(job)
        if ring.stage is job:
            ring.stage = None
        job.state = RESOLVED
        job.status = status
        job.candidates = []

    def _can_write(self, ring):
        if not ring.accepted or ring.accepted[0].state != RESOLVED:
            return False
        return ring.cpl_space is None or ring.cpl_space > 0

    def _write_record(self, ring):
        job = ring.accepted[0]
        if ring.fail_record_seq is not None and job.seq == ring.fail_record_seq:
            ring.fail_record_seq = None
            self._fatal(ring)
            return
        ring.accepted.pop(0)
        job.state = RECORDED
        ring.records.append(job)
        if ring.cpl_space is not None:
            ring.cpl_space -= 1

    def _fatal(self, ring):
        """A job-record write failed: the ring stops, its accepted jobs leave without a
        record and its part of every current occasion is closed, unless the ring was
        already aborting."""
        starts = not ring.aborting
        for job in ring.accepted:
            if job.state != RESOLVED:
                job.status = JOB_ABORTED
                job.candidates = []
            job.state = DROPPED
        ring.accepted = []
        ring.stage = None
        ring.active = []
        ring.enabled = False
        ring.fatal = True
        ring.aborting = True
        if starts:
            self._close_ring(ring.index)

    def _abort_end(self, ring):
        ring.aborting = False

    def _close_ring(self, ring_index):
        for region in self.regions:
            if (region.ring_mask >> ring_index) & 1:
                region.closed.add(ring_index)

    # RELEASE
    def _release_due(self, index):
        region = self.regions[index]
        mask = region.ring_mask
        if mask == 0:
            return False
        if any((mask >> r) & 1 and r not in region.closed for r in range(NUM_RINGS)):
            return False
        return not any(job.counts and job.region == index and job.occasion == region.counter
                       for job in self.jobs)

    def _release(self, index, cause):
        region = self.regions[index]
        occasion = region.counter
        for ring in self.rings:
            for job in list(ring.active):
                if job.region == index and job.occasion == occasion:
                    job.candidates = [WITHDRAWN if status is None else status
                                      for status in job.candidates]
                    self._resolve(job, OK)
        self._advance(index, cause, occasion)

    def _advance(self, index, cause, occasion=None):
        """An abort closes only the occasions current at its start, so no part is carried."""
        region = self.regions[index]
        occasion = region.counter if occasion is None else occasion
        region.counter = (region.counter + 1) % (1 << OCCASION_BITS)
        self._clear_slots(index)
        region.closed = set()
        self.releases.append((index, occasion, cause))


def last_cce_order(stream):
    """Occasions (region, tag) in the order in which their last CCEs appear in a stream of
    (region, cce, tag)."""
    last = {}
    for position, (region, _, tag) in enumerate(stream):
        last[(region, tag)] = position
    return sorted(last, key=last.get)


def rule_order(jobs_by_occasion, order, rng, rings=NUM_RINGS, closes=lambda job: job.last):
    """Per-ring posting lists that follow the rule: each ring's jobs in the order of their
    occasions' last CCEs, a ring's closing job last among its jobs of the occasion.

    jobs_by_occasion maps an occasion key to [(ring, job)], and closes tells a closing job.
    Jobs of one occasion on one ring are shuffled, except that the closing job stays last.
    """
    lists = {ring: [] for ring in range(rings)}
    for key in order:
        by_ring = {}
        for ring, job in jobs_by_occasion.get(key, []):
            by_ring.setdefault(ring, []).append(job)
        for ring, jobs in by_ring.items():
            closing = [job for job in jobs if closes(job)]
            others = [job for job in jobs if not closes(job)]
            rng.shuffle(others)
            lists[ring] += others + closing
    return lists


def interleave(lists, rng):
    """One merge of several lists, each kept in its own order, chosen at random."""
    cursors = {key: 0 for key in lists}
    out = []
    while True:
        open_keys = [key for key in lists if cursors[key] < len(lists[key])]
        if not open_keys:
            return out
        key = rng.choice(open_keys)
        out.append((key, lists[key][cursors[key]]))
        cursors[key] += 1
