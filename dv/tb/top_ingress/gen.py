import runpy
import sys
from pathlib import Path

sys.argv[1:1] = ["--group", "top_ingress"]
runpy.run_path(str(Path(__file__).resolve().parents[1] / "top" / "gen.py"), run_name="__main__")
