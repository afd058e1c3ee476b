"""PI demand loop of a T-CONT alone on its port, with SDUs of 1,500 bytes."""

import pyuvm

from top.test_top_loop_alone import AloneStepBase


@pyuvm.test()
class AloneFixedStepUp(AloneStepBase):
    """Fixed SDUs of 1,500 bytes at a constant rate step from 20% to 80% of a maximum of 10,000
    words, 30 DBA cycles a level, and the grant settles within 5% of the units sent in 16 DBA
    cycles."""

    SEED = 192
    KIND = "fixed"
    MAXIMA = {0: 10000}
    WATCHDOG_CYCLES = 300000
    LEVELS = ((0.2, 30), (0.8, 30))
    CHECKED = (1,)
