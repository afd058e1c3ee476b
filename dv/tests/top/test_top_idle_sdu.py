"""Idle XGEM words with on-off sources of whole SDUs in closed loop."""

import os

import pyuvm

import onu_queue

from top.loopcommon import sdu_onoff_population
from top.test_top_idle import OnOffIdle


@pyuvm.test()
class SduOnOffIdle(OnOffIdle):
    """Idle words stay at or below 10% of granted words once the loop has converged, with ONU
    sources whose SDUs arrive whole.

    The port and its figures are those of OnOffIdle. The eight CBR T-CONTs
    release whole SDUs of the mix at their constant rate, and the on-off
    T-CONTs release fixed SDUs of 1,500 bytes, the mix at a constant rate and
    Poisson arrivals of the mix in turn while on, so the units that reach a
    queue vary by up to an SDU from frame to frame. IDLE_SEED in the
    environment replaces the seed (make idle-seeds-sdu).
    """

    SEED = int(os.environ.get("IDLE_SEED", "184"))

    def population(self):
        variant = onu_queue.HEADER_UNITS.index(self.env.deframer.population(0).header_units)
        return sdu_onoff_population(self.SEED, variant)
