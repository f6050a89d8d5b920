import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE.parents[0] / "model", HERE):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
