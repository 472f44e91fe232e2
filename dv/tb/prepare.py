#!/usr/bin/env python3

import hashlib
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[2]
script = root / "dv" / "scripts" / "gen_vectors.py"
out = root / "build" / "vectors"
seed = "1"

# The vectors take a minute to write, so they are kept while the script and
# the seed stay the same.
stamp = out / "stamp"
digest = hashlib.sha256(script.read_bytes() + seed.encode()).hexdigest()
if stamp.exists() and stamp.read_text() == digest:
    print(f"{out} is up to date")
    sys.exit(0)
stamp.unlink(missing_ok=True)
code = subprocess.call([sys.executable, str(script), "--seed", seed, "--out", str(out)], cwd=root)
if code == 0:
    stamp.write_text(digest)
sys.exit(code)
