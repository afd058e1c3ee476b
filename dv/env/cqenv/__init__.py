"""Casiquiare-DBA top-level verification environment."""

from .env import CqBaseTest, CqEnv, TcontSpec, build_params
from .traffic import CbrSource, OnOffSource, PoissonSource

__all__ = ["CbrSource", "CqBaseTest", "CqEnv", "OnOffSource", "PoissonSource", "TcontSpec",
           "build_params"]
