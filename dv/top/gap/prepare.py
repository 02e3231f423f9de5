#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

# the run reads this to find the float model
folder = Path(__file__).resolve().parents[2] / "pymodel"
Path("pymodel_path").write_text(f"{folder}\n")

try:
    import numpy  # noqa: F401
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "numpy"], check=True)
