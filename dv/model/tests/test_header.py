"""Register header constants against the reference model."""

import re
from pathlib import Path

from cqmodel import regs

HEADER = Path(__file__).resolve().parents[3] / "sw" / "cq_regs.h"


def header_value(name):
    match = re.search(rf"^#define {name}\s+(0x[0-9A-Fa-f]+)u\s*$", HEADER.read_text(), re.M)
    assert match, f"no {name} in {HEADER}"
    return int(match.group(1), 16)


def test_identification():
    value = header_value("CQ_ID_VALUE")
    assert value == regs.ID_VALUE, f"header 0x{value:08x}, model 0x{regs.ID_VALUE:08x}"
    assert value >> 16 == regs.ID_PREFIX
    assert (value >> 8 & 0xFF, value & 0xFF) == (regs.RELEASE_MAJOR, regs.RELEASE_MINOR)
