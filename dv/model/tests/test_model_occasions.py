import random

import pytest

from gsk_model import occasions
from gsk_model.occasions import (ALL_RINGS, BAD_REGION, BAD_RING, ENGINE_RESET, JOB_ABORTED,
                                 OK, STALE_OCCASION, WITHDRAWN, Block, Job)

SLOTS = 64
URGENT = 0
NORMAL = 1


def _block(regions, masks=None):
    """regions: {index: (base_slot, cce_count)}; masks: {index: ring mask}."""
    block = Block(SLOTS)
    for index, (base, count) in regions.items():
        assert not block.set_slots(index, base, count)
        block.set_ring_mask(index, (masks or {}).get(index, ALL_RINGS))
    return block


def _send(block, stream):
    for region, cce, tag in stream:
        block.send(region, cce, tag)


def _all_ok(block):
    for job in block.jobs:
        assert job.state == occasions.RECORDED, job
        assert job.status == OK, job
        assert all(status == OK for status in job.candidates), job


# RANDOM SCENARIOS OF THE POSTING RULE
def rule_scenario(seed, regions=4, occasions_each=(2, 3), cces=4):
    """Regions with random ring masks, an interleaved stream of their occasions, and jobs
    posted by each occasion's last CCE, split over the rings of the mask."""
    rng = random.Random(seed)
    masks = {index: rng.choice([ALL_RINGS, ALL_RINGS, 1, 2]) for index in range(regions)}
    block = _block({index: (index * cces, cces) for index in range(regions)}, masks)
    per_region = []
    for index in range(regions):
        count = rng.randint(*occasions_each)
        per_region.append([(index, cce, occasion) for occasion in range(count)
                           for cce in rng.sample(range(cces), cces)])
    stream = [item for _, item in occasions.interleave(dict(enumerate(per_region)), rng)]
    jobs = {}
    for region, _, occasion in stream:
        key = (region, occasion)
        if key in jobs:
            continue
        rings = [r for r in range(2) if (masks[region] >> r) & 1]
        listed = []
        for _ in range(rng.randint(1, 3)):
            level = rng.choice([1, 2, 4])
            start = rng.randrange(0, cces, level)
            listed.append((rng.choice(rings), Job(region, occasion,
                                                  [range(start, start + level)])))
        for ring in rings:
            mine = [job for r, job in listed if r == ring]
            if mine:
                mine[-1].last = True
            else:
                listed.append((ring, Job(region, occasion, [], last=True)))
        jobs[key] = listed
    order = occasions.last_cce_order(stream)
    lists = occasions.rule_order(jobs, order, rng)
    return block, stream, lists, rng


@pytest.mark.parametrize("seed", range(200))
def test_posting_rule_never_hangs(seed):
    block, stream, lists, rng = rule_scenario(seed)
    events = [("post", ring, job) for ring, job in occasions.interleave(lists, rng)]
    events = occasions.interleave({"host": events, "stream": [("cce",) + c for c in stream]},
                                  rng)
    for _, event in events:
        if event[0] == "post":
            block.post(event[1], event[2])
        else:
            block.send(*event[1:])
        if rng.random() < 0.3:
            block.settle(rng)
    block.settle(rng)
    assert not block.hung(), block.waiting()
    _all_ok(block)
    expected = {(region, tag) for region, _, tag in stream}
    assert {(region, occasion) for region, occasion, _ in block.releases} == expected
    assert all(cause == "jobs" for _, _, cause in block.releases)


def test_last_cce_order_interleaves_regions():
    stream = [(1, 0, 0), (0, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 0)]
    assert occasions.last_cce_order(stream) == [(0, 0), (0, 1), (1, 0)]


# OR1
OR1_STREAM = [(1, 0, 0), (0, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 0)]  # B0, A0, A0, A1, B0


def _or1_jobs():
    return dict(b0=Job(1, 0, [(0, 1)]), b0_last=Job(1, 0, [(0, 1)], last=True),
                a0=Job(0, 0, [(0, 1)], last=True), a1=Job(0, 1, [(0,)], last=True))


def test_or1_stream_order_of_first_cces_hangs():
    block = _block({0: (0, 2), 1: (2, 2)}, {0: 1, 1: 1})
    jobs = _or1_jobs()
    for name in ("b0", "b0_last", "a0", "a1"):
        block.post(URGENT, jobs[name])
    _send(block, OR1_STREAM)
    block.settle()
    assert block.hung()
    assert jobs["b0"].state == jobs["b0_last"].state == occasions.ACTIVE
    assert jobs["a0"].state == occasions.STAGE
    assert block.stream[0] == (0, 0, 1)


def test_or1_last_cce_order_completes():
    block = _block({0: (0, 2), 1: (2, 2)}, {0: 1, 1: 1})
    jobs = _or1_jobs()
    for name in ("a0", "a1", "b0", "b0_last"):
        block.post(URGENT, jobs[name])
    _send(block, OR1_STREAM)
    block.settle()
    assert not block.hung()
    _all_ok(block)


# OR2
def test_or2_abort_of_the_closing_ring_lets_the_other_ring_run():
    block = _block({0: (0, 4), 1: (4, 4)}, {0: ALL_RINGS, 1: 2})
    closing = block.post(URGENT, Job(0, 0, [], last=True))
    normal = [Job(0, 0, [(0, 1)], last=True), Job(1, 0, [(0, 1)], last=True),
              Job(0, 1, [(2, 3)], last=True), Job(1, 1, [(2, 3)], last=True)]
    for job in normal:
        block.post(NORMAL, job)

    # The abort lands while the closing job's descriptor is read, so it is never accepted
    block.abort(URGENT)
    _send(block, [(0, c, 0) for c in range(4)] + [(1, c, 0) for c in range(4)]
          + [(0, c, 1) for c in range(4)] + [(1, c, 1) for c in range(4)])
    block.settle()
    assert [job.status for job in normal] == [OK] * 4
    assert all(job.state == occasions.RECORDED for job in normal)
    assert not block.stream
    assert closing.state == occasions.POSTED
    assert block.regions[0].counter == 1  # occasion 1 waits for the disabled urgent ring
    assert block.regions[1].counter == 2

    # Re-enabled, the urgent ring runs the discarded descriptor late, then closes occasion 1
    block.enable(URGENT)
    block.post(URGENT, Job(0, 1, [], last=True))
    block.settle()
    assert closing.status == STALE_OCCASION
    assert block.regions[0].counter == 2
    assert not block.hung()


def test_or2_abort_of_an_accepted_closing_job_closes_the_ring():
    block = _block({0: (0, 4)})
    closing = block.post(URGENT, Job(0, 0, [(0, 1)], last=True))
    other = block.post(NORMAL, Job(0, 0, [(2, 3)], last=True))
    block.settle()
    assert closing.state == occasions.ACTIVE
    block.abort(URGENT)
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert closing.status == JOB_ABORTED and other.status == OK
    assert block.regions[0].counter == 1


def test_fatal_stop_closes_the_ring():
    block = _block({0: (0, 4)})
    first = block.post(URGENT, Job(0, 0, [(0,)], last=False))
    block.post(URGENT, Job(0, 0, [(1,)], last=True))
    block.fail_record_write(URGENT, 0)
    other = block.post(NORMAL, Job(0, 0, [(2, 3)], last=True))
    _send(block, [(0, 0, 0)])
    block.settle()
    assert block.rings[URGENT].fatal
    assert first.state == occasions.DROPPED
    _send(block, [(0, c, 0) for c in (1, 2, 3)])
    block.settle()
    assert other.status == OK and block.regions[0].counter == 1


# OR3
def test_or3_full_completion_ring_holds_the_release():
    block = _block({0: (0, 16), 1: (16, 4)}, {0: ALL_RINGS, 1: 2})
    block.set_cpl_space(NORMAL, 0)
    fillers = [block.post(NORMAL, Job(1, 0, [(c % 4,)], last=(c == 7))) for c in range(8)]
    split = block.post(NORMAL, Job(0, 0, [(c,) for c in range(16)], last=True))
    closing = block.post(URGENT, Job(0, 0, [(0, 1)], last=True))
    _send(block, [(1, c, 0) for c in range(4)] + [(0, c, 0) for c in range(16)])
    block.settle()
    assert closing.status == OK
    assert all(job.status == OK and job.state == occasions.RESOLVED for job in fillers)
    assert split.state == occasions.POSTED
    assert block.regions[0].counter == 0
    block.consume(NORMAL)
    block.settle()
    assert split.status == OK and split.candidates == [OK] * 16
    assert block.regions[0].counter == 1
    assert not block.hung()


# OR4
def test_or4_engine_reset_advances_every_region():
    block = _block({0: (0, 8), 1: (8, 4)})
    for _ in range(17):
        block.force(0, block.regions[0].counter)
    assert block.regions[0].counter == 17
    before = [block.post(URGENT, Job(0, 17, [(0, 1, 2, 3)], last=True)),
              block.post(NORMAL, Job(0, 17, [(4, 5, 6, 7)], last=True))]
    _send(block, [(0, c, 17) for c in range(3)])
    block.settle()
    block.engine_reset()
    assert [r.counter for r in block.regions] == [18, 1, 1, 1]
    late = [block.post(URGENT, Job(0, 17, [(0, 1)], last=True))]
    after = [block.post(URGENT, Job(0, 18, [(0, 1, 2, 3)], last=True)),
             block.post(NORMAL, Job(0, 18, [(4, 5, 6, 7)], last=True))]
    _send(block, [(0, c, 17) for c in range(3, 8)] + [(0, c, 18) for c in range(8)])
    block.settle()
    assert [job.status for job in before] == [ENGINE_RESET] * 2
    assert late[0].status == STALE_OCCASION
    _all_ok_jobs(after)
    assert len(block.stale_cces) == 5
    assert block.regions[0].counter == 19
    assert not block.hung()
    records = block.rings[URGENT].records + block.rings[NORMAL].records
    assert sorted(map(id, records)) == sorted(map(id, block.jobs))


def _all_ok_jobs(jobs):
    for job in jobs:
        assert job.status == OK and all(s == OK for s in job.candidates), job


# OR6
def test_or6_higher_numbered_region_refused():
    block = _block({0: (0, 8), 2: (16, 8)})
    assert block.set_slots(1, 4, 8)
    block.set_ring_mask(1, ALL_RINGS)
    rejected = block.post(URGENT, Job(1, 0, [(0,)], last=True))
    lower = block.post(NORMAL, Job(0, 0, [(0,)], last=True))
    _send(block, [(1, 0, 0), (0, 0, 0)])
    block.settle()
    assert rejected.status == BAD_REGION
    assert block.malformed_cces == [(1, 0, 0)]
    assert lower.status == OK and block.regions[0].counter == 0

    # refused whatever the order of the writes, and even beside an illegal lower region
    assert not block.overlap(0) and block.overlap(1)
    block.set_slots(0, 60, 8)
    assert not block.region_legal(0) and block.overlap(2) is False and not block.overlap(1)
    block.set_slots(1, 58, 4)
    assert block.overlap(1) and not block.region_legal(1)
    block.set_slots(0, 0, 0)
    assert not block.overlap(1) and block.region_legal(1)


def test_ring_outside_the_mask_rejected():
    block = _block({0: (0, 4), 1: (4, 4)}, {0: 1, 1: 0})
    job = block.post(NORMAL, Job(0, 0, [(0,)], last=True))
    empty_mask = block.post(URGENT, Job(1, 0, [(0,)], last=True))
    table_error = block.post(NORMAL, Job(0, 0, [(0,)], last=True, rejection=0x1F))
    descriptor_error = block.post(NORMAL, Job(0, 0, [(0,)], last=True, rejection=0x16))
    block.settle()
    assert job.status == BAD_RING and job.state == occasions.RECORDED
    assert empty_mask.status == BAD_RING
    assert table_error.status == BAD_RING
    assert descriptor_error.status == 0x16
    block.force(1, 0)
    assert block.regions[1].counter == 1


def test_mask_resets_to_no_ring():
    block = Block(SLOTS)
    block.set_slots(0, 0, 4)
    job = block.post(URGENT, Job(0, 0, [(0,)], last=True))
    block.settle()
    assert job.status == BAD_RING


# CLOSING JOBS
@pytest.mark.parametrize("empty_ring", [URGENT, NORMAL])
def test_empty_closing_job(empty_ring):
    block = _block({0: (0, 4)})
    empty = block.post(empty_ring, Job(0, 0, [], last=True))
    full = block.post(1 - empty_ring, Job(0, 0, [(0, 1, 2, 3)], last=True))
    block.settle()
    assert empty.state == occasions.RECORDED and empty.candidates == []
    assert block.regions[0].counter == 0
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert empty.status == OK and empty.candidates == []
    assert full.status == OK and block.regions[0].counter == 1


def test_empty_closing_job_of_a_newer_occasion_waits():
    block = _block({0: (0, 4)}, {0: 1})
    later = block.post(URGENT, Job(0, 1, [], last=True))
    block.settle()
    assert later.state == occasions.ACTIVE and block.regions[0].counter == 0
    block.force(0, 0)
    block.settle()
    assert later.status == OK and block.regions[0].counter == 2


def test_one_ring_closing_does_not_release():
    block = _block({0: (0, 4)})
    job = block.post(URGENT, Job(0, 0, [(0, 1)], last=True))
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert job.state == occasions.RECORDED and job.status == OK
    assert block.regions[0].counter == 0


# OUT OF ORDER, ENDED BY FORCE
def crossed_scenario():
    """Each ring fills its slots with jobs of a region's next occasion and then closes the
    other region's first occasion."""
    block = _block({0: (0, 8), 1: (8, 8)})
    jobs = {
        URGENT: [Job(0, 1, [(0, 1, 2, 3)]), Job(0, 1, [(0, 1, 2, 3)], last=True),
                 Job(1, 0, [(0, 1, 2, 3)], last=True), Job(0, 0, [], last=True)],
        NORMAL: [Job(1, 1, [(0, 1, 2, 3)]), Job(1, 1, [(0, 1, 2, 3)], last=True),
                 Job(0, 0, [(0, 1, 2, 3)], last=True), Job(1, 0, [], last=True)],
    }
    for ring, listed in jobs.items():
        for job in listed:
            block.post(ring, job)
    _send(block, [(r, c, 0) for r in (0, 1) for c in range(8)]
          + [(r, c, 1) for r in (0, 1) for c in range(8)])
    return block, jobs


def test_crossed_occasions_hang_until_force():
    block, jobs = crossed_scenario()
    block.settle()
    assert block.hung()
    assert [r.counter for r in block.regions[:2]] == [0, 0]
    for ring in (URGENT, NORMAL):
        assert [job.state for job in jobs[ring]] == [occasions.ACTIVE, occasions.ACTIVE,
                                                    occasions.STAGE, occasions.POSTED]
    block.force(0, 0)
    block.force(1, 0)
    block.settle()
    assert not block.hung()
    for ring in (URGENT, NORMAL):
        first, second, third, fourth = jobs[ring]
        assert first.status == second.status == OK
        assert first.candidates == second.candidates == [OK]
        assert third.status == STALE_OCCASION
        assert fourth.status == STALE_OCCASION
        assert [job.seq for job in block.rings[ring].records] == [0, 1, 2, 3]


def test_force_withdraws_waiting_candidates():
    block = _block({0: (0, 8)})
    job = block.post(URGENT, Job(0, 0, [(0, 1), (4, 5)], last=True))
    block.post(NORMAL, Job(0, 0, [], last=True))
    _send(block, [(0, 0, 0), (0, 1, 0)])
    block.settle()
    assert job.candidates == [OK, None]
    block.force(0, 0)
    block.settle()
    assert job.status == OK and job.candidates == [OK, WITHDRAWN]
    assert block.regions[0].counter == 1


def test_tag_classes():
    assert occasions.tag_class(1, 17) == "current"
    assert occasions.tag_class(2, 17) == "newer"
    assert occasions.tag_class(0, 17) == "older"
    assert occasions.tag_class(9, 17) == "older"
    assert occasions.older(17, 18) and not occasions.older(18, 18)
    assert occasions.older(255, 0) and not occasions.older(0, 255)
    assert occasions.older(128, 0) and not occasions.older(127, 0)


def test_abort_closes_only_the_occasion_current_at_its_start():
    """The abort closes the urgent ring's part of occasion 1 and carries nothing into
    occasion 2, which waits for the urgent ring's own closing job (this case carried the
    part before the abort rule was narrowed)."""
    block = _block({0: (0, 4)})
    block.set_cpl_space(URGENT, 0)
    held = block.post(URGENT, Job(0, 0, [(0,)], last=True))
    other = block.post(NORMAL, Job(0, 0, [(1,)], last=True))
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert held.state == occasions.RESOLVED and block.regions[0].counter == 1

    # ABORT stays 1 while the held record waits for space
    block.abort(URGENT)
    block.post(NORMAL, Job(0, 1, [], last=True))
    block.settle()
    assert block.rings[URGENT].aborting and block.regions[0].counter == 2
    assert block.regions[0].closed == set()
    block.post(NORMAL, Job(0, 2, [], last=True))
    block.settle()
    assert block.regions[0].counter == 2 and block.regions[0].closed == {NORMAL}
    block.consume(URGENT)
    block.settle()
    assert held.status == JOB_ABORTED and other.status == OK
    assert not block.rings[URGENT].aborting

    # re-enabled, the urgent ring closes occasion 2 itself
    block.enable(URGENT)
    block.post(URGENT, Job(0, 2, [], last=True))
    block.settle()
    assert block.regions[0].counter == 3 and block.regions[0].closed == set()


def test_abort_of_the_only_ring_releases_once():
    """A region on the aborted ring alone advances once, however long ABORT reads 1."""
    block = _block({0: (0, 4)}, {0: 1 << URGENT})
    block.set_cpl_space(URGENT, 0)
    held = block.post(URGENT, Job(0, 0, [(0,)], last=True))
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert held.state == occasions.RESOLVED and block.regions[0].counter == 1
    block.abort(URGENT)
    for _ in range(5):
        block.settle()
    assert block.rings[URGENT].aborting and block.regions[0].counter == 2
    block.consume(URGENT)
    block.settle()
    assert held.status == JOB_ABORTED and block.regions[0].counter == 2


def first_cce_order(stream):
    first = {}
    for position, (region, _, tag) in enumerate(stream):
        first.setdefault((region, tag), position)
    return sorted(first, key=first.get)


def test_first_cce_order_can_hang():
    """Posting by the first CCE of each occasion breaks for some interleavings (OR1)."""
    hung = 0
    for seed in range(200):
        block, stream, lists, rng = rule_scenario(seed)
        jobs = {}
        for ring, listed in lists.items():
            for job in listed:
                jobs.setdefault((job.region, job.occasion), []).append((ring, job))
        lists = occasions.rule_order(jobs, first_cce_order(stream), rng)
        for ring, listed in lists.items():
            for job in listed:
                block.post(ring, job)
        _send(block, stream)
        block.settle()
        hung += block.hung()
    assert hung > 0


def test_force_names_its_occasion():
    block = _block({0: (0, 4)})
    job = block.post(URGENT, Job(0, 0, [(0,)], last=True))
    block.settle()
    block.force(0, 1)
    assert block.regions[0].counter == 0 and job.state == occasions.ACTIVE
    block.force(0, 0)
    block.settle()
    assert block.regions[0].counter == 1 and job.candidates == [WITHDRAWN]
    block.force(0, 0)
    assert block.regions[0].counter == 1


def test_overlap_under_traffic_withdraws():
    block = _block({0: (0, 8), 1: (8, 8)})
    job = block.post(URGENT, Job(1, 0, [(0, 1)], last=True))
    block.post(NORMAL, Job(1, 0, [], last=True))
    block.settle()
    assert job.state == occasions.ACTIVE
    block.set_slots(1, 4, 8)
    _send(block, [(1, 0, 0), (1, 1, 0)])
    block.settle()
    assert job.candidates == [None] and len(block.malformed_cces) == 2
    block.force(1, 0)
    block.settle()
    assert job.status == OK and job.candidates == [WITHDRAWN]


def test_closing_job_posted_late_counts_if_accepted_first():
    block = _block({0: (0, 4)}, {0: 1})
    closing = block.post(URGENT, Job(0, 0, [(0,)], last=True))
    late = block.post(URGENT, Job(0, 0, [(1,)]))
    block.settle()
    assert late.state == occasions.ACTIVE
    _send(block, [(0, c, 0) for c in range(4)])
    block.settle()
    assert closing.status == OK and late.status == OK and block.regions[0].counter == 1

    after = block.post(URGENT, Job(0, 0, [(1,)]))
    block.settle()
    assert after.status == STALE_OCCASION


# ONE OUTCOME WHATEVER THE ORDER OF STEPS
def _outcome(block):
    jobs = [(job.ring, job.seq, job.state, job.status, tuple(job.candidates))
            for job in block.jobs]
    return jobs, [region.counter for region in block.regions]


def _crossed(rng):
    block, _ = crossed_scenario()
    block.settle(rng)
    held = _outcome(block)
    block.force(0, 0)
    block.force(1, 0)
    block.settle(rng)
    return held, _outcome(block)


def _split_full_cpl(rng):
    block = _block({0: (0, 16), 1: (16, 4)}, {0: ALL_RINGS, 1: 2})
    block.set_cpl_space(NORMAL, 1)
    for _ in range(9):
        block.post(NORMAL, Job(1, 0, [(0,)], rejection=0x16))
    block.post(NORMAL, Job(0, 0, [(c,) for c in range(16)], last=True))
    block.post(URGENT, Job(0, 0, [(12, 13, 14, 15)], last=True))
    _send(block, [(0, c, 0) for c in range(16)])
    block.settle(rng)
    held = _outcome(block)
    block.consume(NORMAL)
    block.settle(rng)
    return held, _outcome(block)


def _abort_closing_ring(rng):
    block = _block({0: (0, 8), 1: (8, 8)}, {0: ALL_RINGS, 1: 2})
    block.post(URGENT, Job(0, 0, [(0, 1, 2, 3)], last=True))
    for occasion in (0, 1):
        for region in (0, 1):
            block.post(NORMAL, Job(region, occasion, [(0, 1, 2, 3), (4, 5, 6, 7)], last=True))
    block.abort(URGENT)
    block.settle(rng)
    _send(block, [(r, c, o) for o in (0, 1) for r in (0, 1) for c in range(8)])
    block.settle(rng)
    held = _outcome(block)
    block.enable(URGENT)
    block.post(URGENT, Job(0, 1, [], last=True))
    block.settle(rng)
    return held, _outcome(block)


@pytest.mark.parametrize("scenario", [_crossed, _split_full_cpl, _abort_closing_ring])
def test_review_scenarios_have_one_outcome(scenario):
    """The top-level tests write their events once the block has come to rest, so the
    model's outcome must not depend on the order of the steps in between."""
    fixed = scenario(None)
    for seed in range(100):
        assert scenario(random.Random(seed)) == fixed, seed


# ILLEGAL REGIONS AND MOVED REGIONS
ILLEGAL_REGIONS = {
    "past_end": dict(slots=(60, 8)),
    "beyond_end": dict(slots=(64, 4)),
    "duration": dict(slots=(8, 8), map=dict(duration=0)),
    "shift_index": dict(slots=(8, 8), map=dict(shift_index=275)),
    "bundle_for_duration": dict(slots=(8, 8), map=dict(duration=3, interleaved=True,
                                                       bundle_size=2)),
    "bundle_count": dict(slots=(8, 2), map=dict(interleaved=True, bundle_size=6,
                                                interleaver_size=3)),
}


@pytest.mark.parametrize("case", sorted(ILLEGAL_REGIONS))
def test_cces_of_an_illegal_region_are_malformed_whatever_their_tag(case):
    setting = ILLEGAL_REGIONS[case]
    block = _block({0: (0, 8)})
    block.set_slots(1, *setting["slots"])
    block.set_map(1, **setting.get("map", {}))
    block.set_ring_mask(1, ALL_RINGS)
    assert not block.region_legal(1) and not block.overlap(1)
    rejected = block.post(URGENT, Job(1, 0, [(0,)], last=True))
    legal = block.post(NORMAL, Job(0, 0, [(0, 1, 2, 3), (4, 5, 6, 7)], last=True))
    bad = [(1, 1, 0), (1, 0, 1), (1, 1, 15)]
    _send(block, [(0, c, 0) for c in range(4)] + bad + [(0, c, 0) for c in range(4, 8)])
    block.settle()
    assert rejected.status == BAD_REGION
    assert block.malformed_cces == bad and block.stale_cces == []
    assert legal.status == OK and legal.candidates == [OK, OK]
    assert not block.stream and not block.valid_cces(1)


def test_legal_interleaved_region():
    block = _block({})
    block.set_slots(0, 0, 3)
    block.set_map(0, interleaved=True, bundle_size=6, interleaver_size=3)
    assert block.region_legal(0)
    block.set_map(0, duration=3, interleaved=True, bundle_size=3, interleaver_size=6)
    assert block.region_legal(0)


def test_moved_region_keeps_its_slots_until_its_release():
    block = _block({0: (0, 8)})
    _send(block, [(0, c, 0) for c in range(8)])
    block.settle()
    assert set(block.valid_slots) == set(range(8))
    assert not block.set_slots(0, 16, 8)
    assert set(block.valid_slots) == set(range(8))
    assert not block.set_slots(1, 0, 8)
    assert block.valid_cces(1) == set(range(8))
    block.force(0, 0)
    assert block.valid_slots == {} and block.regions[0].counter == 1


def test_release_before_a_move_leaves_no_valid_slot():
    block = _block({0: (0, 8)})
    _send(block, [(0, c, 0) for c in range(8)])
    block.settle()
    block.force(0, 0)
    assert not block.set_slots(0, 16, 8)
    assert not block.set_slots(1, 0, 8)
    block.set_ring_mask(1, ALL_RINGS)
    job = block.post(URGENT, Job(1, 0, [(0, 1, 2, 3)], last=True))
    block.post(NORMAL, Job(1, 0, [], last=True))
    block.settle()
    assert job.candidates == [None]
    _send(block, [(1, c, 0) for c in range(8)])
    block.settle()
    assert job.status == OK and job.candidates == [OK]
    assert block.stale_cces == [] and block.malformed_cces == []
    assert block.regions[1].counter == 1 and block.regions[0].counter == 1


def test_release_before_a_refusing_move_leaves_no_valid_slot():
    block = _block({0: (0, 8), 1: (8, 8)})
    _send(block, [(1, c, 0) for c in range(8)])
    block.settle()
    block.force(1, 0)
    assert not block.set_slots(0, 8, 8)
    assert block.overlap(1) and block.valid_slots == {}
    job = block.post(URGENT, Job(0, 0, [(0, 1, 2, 3)], last=True))
    block.post(NORMAL, Job(0, 0, [], last=True))
    block.settle()
    assert job.candidates == [None]
    _send(block, [(0, c, 0) for c in range(8)])
    block.settle()
    assert job.status == OK and job.candidates == [OK]
    assert block.regions[0].counter == 1 and block.regions[1].counter == 1


def test_release_of_a_refused_region_keeps_the_lower_slots():
    block = _block({0: (0, 8)})
    assert block.set_slots(1, 4, 8)
    _send(block, [(0, c, 0) for c in range(8)])
    block.settle()
    block.force(1, 0)
    assert set(block.valid_slots) == set(range(8))
    assert not block.set_slots(1, 8, 8)
    assert set(block.valid_slots) == set(range(8))


def test_rewrite_of_a_region_keeps_its_slots():
    block = _block({0: (0, 8), 1: (8, 8)})
    _send(block, [(0, c, 0) for c in range(8)] + [(1, c, 0) for c in range(8)])
    block.settle()
    assert not block.set_slots(0, 0, 8)
    assert set(block.valid_slots) == set(range(16))
    assert block.regions[0].counter == 0 and len(block.releases) == 0


@pytest.mark.parametrize("order", [(3, 3), (5, 2, 4, 5)])
def test_repeated_cce_is_held_until_the_release_then_stale(order):
    block = _block({0: (0, 8)}, {0: 1})
    _send(block, [(0, c, 0) for c in order])
    block.settle()
    assert list(block.stream) == [(0, order[-1], 0)]
    assert block.stale_cces == []
    block.post(URGENT, Job(0, 0, [], last=True))
    block.settle()
    assert block.regions[0].counter == 1
    assert block.stale_cces == [(0, order[-1], 0)] and not block.stream
