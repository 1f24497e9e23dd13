"""Bit-true reference model of the tracking engine."""

from . import arith, cases, config, corr, engine, loops, program, signal, sources, sync
from .config import ChannelConfig
from .engine import Engine, ModelAmbiguity, Op, Result

__all__ = ["arith", "cases", "config", "corr", "engine", "loops", "program", "signal", "sources", "sync",
           "ChannelConfig", "Engine", "ModelAmbiguity", "Op", "Result"]
