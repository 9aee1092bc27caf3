import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "encoder"))
