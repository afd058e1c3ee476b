"""Grants above the per-record limit."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec

from top.topcommon import check_states, standard_port

PERIOD = 4000


@pyuvm.test()
class SplitRecords(CqBaseTest):
    """Grants above 16,383 words split into two and three records, with the PLOAMu on the first.

    Design-review row 10.
    """

    SEED = 81
    WATCHDOG_CYCLES = 100000

    async def body(self):
        params = self.params
        large = params.max_grant
        specs = [
            TcontSpec(0, 0x31, 0, fixed_size=large, interval=2, assured=20000, maximum=20000,
                      source=CbrSource(30000)),
            TcontSpec(1, 0x32, 1, assured=600, maximum=900, source=CbrSource(700)),
            TcontSpec(2, 0x33, 2, assured=200, maximum=400, source=CbrSource(100)),
            TcontSpec(3, 0x34, 2, assured=300, maximum=400, source=CbrSource(100)),
        ]
        await standard_port(self, 0, specs, cycle_log2=0, gaps=(16, 16, 16, 16), ploam=(0,))
        self.start_syncs({0: PERIOD}, {})
        splits = {"records": 0}

        def count_splits(port, frame_list, start, end):
            sizes = [record.size for record in frame_list.records if record.alloc_id == 0x31]
            splits["records"] = max(splits["records"], len(sizes))

        self.scoreboard.list_hooks.append(count_splits)
        await self.frames(0, 8)
        self.scoreboard.check(splits["records"] >= 3,
                              f"the large grant never took three records (at most {splits['records']})")
        await check_states(self, 0, range(4))
        await self.check_counters(0)
        self.logger.info(f"large grants split into up to {splits['records']} records")
