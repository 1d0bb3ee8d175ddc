#!/usr/bin/env python3
"""Print the figures of the memory wrapper's layout build as a table and judge them.

Usage: report.py BUILD_DIR

The block's report reader does the work, on the wrapper's design name and with the same criteria.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "layout"))

import report  # noqa: E402

report.DESIGN = "pcs_mem_wrapper"

if __name__ == "__main__":
    sys.exit(report.main())
