import os
import runpy
import sys
from pathlib import Path

# the model reads the build sizes when it is imported
os.environ["HSD_RX8_BUILD"] = "1"
sys.argv[1:1] = ["--group", "top_rx8"]
runpy.run_path(str(Path(__file__).resolve().parents[1] / "top" / "gen.py"), run_name="__main__")
