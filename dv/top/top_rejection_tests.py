import pyuvm

from gsk_tb import model
from gsk_tb.top_env import (NORMAL, CheckJobsSequence, PostJobsSequence, occasion_llrs,
                            ring_mask)
from top_tests import LIMIT, RNTI, TopTest

Candidate = model.blind.Candidate
Region = model.coreset.Region


# CANDIDATE-TABLE ERRORS
@pyuvm.test()
class test_top_table_error_index(TopTest):
    """Table errors name their descriptor word and the lowest failing candidate in INFO."""

    async def body(self):
        bench = self.bench
        setup = (await self.regions({0: Region(16)}, ring_mask(NORMAL)))[0]
        tables = [
            ("K 124 above E 108 at candidate 2", [Candidate(0, 4), Candidate(4, 2),
                                                   Candidate(8, 1)], (40, 100)),
            ("K 124 above E 108 at candidate 1", [Candidate(0, 2), Candidate(2, 1)], (100,)),
            ("AGG_LEVEL 3 at candidate 1", [Candidate(0, 4), Candidate(4, 3)], (40,)),
        ]
        jobs = []
        for label, cands, sizes in tables:
            spec = self.spec(setup, 0, cands, sizes=sizes, last_of_occasion=False)
            if spec.reject(self.build) is None:
                self.failures.append((label, "a table error in the model", "none"))
            jobs.append((1, spec))

        good = self.spec(setup, 0, [Candidate(0, 4)])
        llrs = occasion_llrs(setup.region, [(Candidate(0, 4), self.payload(40), RNTI, 6.0, 9)],
                             self.rng)
        good.predict(llrs)
        jobs.append((1, good))
        self.figures["info"] = [hex(spec.expect_info) for _, spec in jobs[:-1]]

        await PostJobsSequence("post", bench, jobs).start()
        await bench.stream(0, 0, llrs)
        await CheckJobsSequence("check", bench, jobs, self.failures, LIMIT).start()
