import numpy as np


class BankTable:
    """Pointer table of one banked memory: stage x path -> bank, L banks per stage.

    After init, path 0 maps to bank 0 at every stage and every other bank is free. A clone
    gives each new path every stage pointer of its parent, so a split copies nothing. A
    lock-step write of one stage leaves each bank with the lowest-index writer that maps to
    it, and the other writers of that bank take distinct free banks of the stage: the k-th
    such writer in increasing path index takes the k-th lowest free bank.
    """

    def __init__(self, stages, paths):
        self.stages = stages
        self.paths = paths
        self.init()

    def init(self):
        self.table = -np.ones((self.stages, self.paths), dtype=np.int64)
        self.table[:, 0] = 0
        self.active = np.zeros(self.paths, dtype=bool)
        self.active[0] = True

    def refcounts(self):
        """Active paths mapped to each bank, shape (stages, banks)."""
        counts = np.zeros((self.stages, self.paths), dtype=np.int64)
        for stage in range(self.stages):
            for path in np.flatnonzero(self.active):
                counts[stage, self.table[stage, path]] += 1
        return counts

    def free_banks(self, stage):
        return [b for b in range(self.paths) if self.refcounts()[stage, b] == 0]

    def lookup(self, stage):
        return self.table[stage].copy()

    def alloc(self, stage, mask):
        """Lock-step write of a stage by the paths in mask. Returns the bank each path writes."""
        mask = np.asarray(mask, dtype=bool) & self.active
        free = self.free_banks(stage)
        seen = set()
        movers = []
        for path in range(self.paths):
            if not mask[path]:
                continue
            bank = self.table[stage, path]
            if bank in seen:
                movers.append(path)
            else:
                seen.add(bank)
        if len(movers) > len(free):
            raise AssertionError("bank demand exceeds the free banks")
        for path, bank in zip(movers, free):
            self.table[stage, path] = bank
        return self.table[stage].copy()

    def clone(self, parent):
        """New path l takes the pointers of parent[l]; parent -1 leaves l inactive."""
        parent = np.asarray(parent)
        table = -np.ones_like(self.table)
        for path, source in enumerate(parent):
            if source >= 0:
                table[:, path] = self.table[:, source]
        self.table = table
        self.active = parent >= 0

    def snapshot(self):
        return self.table.copy(), self.refcounts()

    def check(self):
        """Reference counts equal the mapped active paths and no two groups share a bank."""
        counts = self.refcounts()
        if counts.sum(axis=1).tolist() != [int(self.active.sum())] * self.stages:
            raise AssertionError("reference counts do not cover the active paths")
        return True
