"""Reference model of Mountaintop-CONC."""

from .model import run, run_file, run_lines
from .stimulus import ModelError, parse

__all__ = ["ModelError", "parse", "run", "run_file", "run_lines"]
