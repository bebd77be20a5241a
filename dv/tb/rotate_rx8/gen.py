import os
import runpy
from pathlib import Path

# the model reads the build sizes when it is imported
os.environ["HSD_RX8_BUILD"] = "1"
runpy.run_path(str(Path(__file__).resolve().parents[1] / "rotate" / "gen.py"), run_name="__main__")
