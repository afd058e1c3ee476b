"""Casiquiare-DBA reference model."""

from .entries import FrameList, Header, Record, SlaEntry, StateEntry
from .model import CqModel, ModelAmbiguity, ModelError, Profile, placed_grant
from .params import Params

__all__ = [
    "CqModel", "FrameList", "Header", "ModelAmbiguity", "ModelError", "Params", "Profile", "Record",
    "SlaEntry", "StateEntry", "placed_grant",
]
