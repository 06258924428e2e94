#!/usr/bin/env python3
"""Register list for the small-build register test, shared with clm_regs."""

import runpy
from pathlib import Path

runpy.run_path(str(Path(__file__).resolve().parents[1] / "clm_regs" / "gen.py"), run_name="__main__")
