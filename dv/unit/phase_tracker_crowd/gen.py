#!/usr/bin/env python3
# ============================================================================
# gen.py : phase tracker bursts with sixteen long bursts added
# ============================================================================
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
subprocess.run([sys.executable, os.path.join(HERE, "..", "phase_tracker", "gen.py"), sys.argv[1],
                "crowd"], check=True)
