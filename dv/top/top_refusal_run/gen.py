#!/usr/bin/env python3
# ============================================================================
# gen.py : stimulus from the case file named after this test
# ============================================================================

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))

import rbd_recovery  # noqa: E402

if __name__ == "__main__":
    rbd_recovery.run_case(os.path.basename(HERE), sys.argv[1])
