#!/usr/bin/env python3

import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[2]
script = root / "dv" / "scripts" / "gen_vectors.py"
sys.exit(subprocess.call([sys.executable, str(script), "--seed", "1",
                          "--out", str(root / "build" / "vectors")], cwd=root))
