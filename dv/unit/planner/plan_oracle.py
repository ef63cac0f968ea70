"""Expected plan slot contents of a request, from the Python model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from gsk_model import coding, planner  # noqa: E402
from gsk_model import crc as crc_lib  # noqa: E402


def information_positions(n, k, e, mode):
    """The K most reliable positions below N that rate matching leaves free."""
    prefrozen = coding.prefrozen_set(n, k, e) if mode != coding.REPEAT else set()
    order = [int(q) for q in coding.reliability_order(n) if int(q) not in prefrozen]
    return sorted(order[len(order) - k:])


def model_plan(n, k, a, e, mode):
    """Model plan of any (N, K, E), including lengths that the DCI rules would not pick."""
    assert k == a + 24
    pattern = coding.input_interleaver(k)
    kinds = np.where(pattern < a, planner.PAYLOAD, planner.CRC)
    index = np.where(pattern < a, pattern, pattern - a)
    rows, crc_init = crc_lib.dci_check_rows(a)
    plan = planner.make_plan(n, information_positions(n, k, e, mode), kinds, index, a, rows,
                             crc_init)
    if coding.select_n_log2(k, e, 10) == n.bit_length() - 1 or \
            coding.select_n_log2(k, e, 9) == n.bit_length() - 1:
        nmax = 10 if n == 1024 else 9
        reference = planner.dci_plan(a, e, nmax)
        if reference.n == n:
            assert planner.node_words(reference) == planner.node_words(plan)
    return plan


def build_plan(n, k, a, e, mode):
    """Return (header, nodes, infos) of one request."""
    plan = model_plan(n, k, a, e, mode)
    header = dict(n_log2=plan.n_log2, k=plan.k, a=plan.a, num_nodes=len(plan.nodes),
                  crc_init=int(plan.crc_init))
    infos = [(word["is_crc"], word["index"], word["row"]) for word in planner.info_words(plan)]
    return header, planner.node_words(plan), infos


def dci_jobs(n_max_log2_list=(9, 10), a_range=range(1, 141)):
    """Every (N, K, A, E, mode) of a decode job: E = 108 * AL and K not above E."""
    for n_max_log2 in n_max_log2_list:
        for al in (1, 2, 4, 8, 16):
            e = 108 * al
            for a in a_range:
                k = a + 24
                if k > e:
                    continue
                n = 1 << coding.select_n_log2(k, e, n_max_log2)
                yield n, k, a, e, coding.rm_mode(k, e, n)
