import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BINARIES = {"full": "build/test/top/verilator/Vtb", "reduced": "build/test/top_reduced/verilator/Vtb",
            "rx8": "build/test/top_rx8/verilator/Vtb"}

# output ready pattern, data gap and channel gap of a phase
SETTINGS = [
    ("random", 2, 1),
    ("random", 0, 0),
    ("single", 3, 2),
    ("single", 0, 0),
    ("long", 0, 0),
    ("long", 2, 2),
    ("boundary", 0, 0),
    ("boundary", 1, 0),
    ("stretch", 0, 0),
    ("always", 0, 0),
]

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)


def phases_of(seed, data_beats):
    """Two phases of different stall settings, and now and then a reset in mid-traffic before them."""
    rng = random.Random(seed)
    rows = []
    if data_beats > 64 and rng.random() < 0.25:
        rows.append(("random", 1, 1, rng.randrange(1, data_beats - 32), rng.random() < 0.5))
    for ready, data_gap, ch_gap in rng.sample(SETTINGS, 2):
        rows.append((ready, data_gap, ch_gap, 0, rng.random() < 0.2))
    return rows


def run_seed(args, seed):
    folder = Path(args.out) / f"seed{seed}"
    shutil.rmtree(folder, ignore_errors=True)
    env = dict(os.environ)
    if args.build == "reduced":
        env["HSD_REDUCED_BUILD"] = "1"
    if args.build == "rx8":
        env["HSD_RX8_BUILD"] = "1"
    start = time.time()
    generated = subprocess.run([sys.executable, "dv/tb/top/gen.py", "--group", "soak", "--seed", str(seed),
                                "--out", str(folder)], cwd=ROOT, env=env, capture_output=True, text=True)
    if generated.returncode != 0:
        return seed, "vectors-error", 0, 0, 0, "-", time.time() - start, generated.stdout[-300:] + generated.stderr[-300:]
    counts = re.search(r"(\d+) data beats, (\d+) llr beats", generated.stdout)
    data_beats, llr_beats = int(counts.group(1)), int(counts.group(2))
    ch_beats = sum(1 for _ in open(folder / "model/random_mix/ch_beats.hex"))

    rows = phases_of(seed, data_beats)
    lines = ["# scenario directory ready data_gap ch_gap cut overlap regcheck hard throughput needs"]
    for ready, data_gap, ch_gap, cut, regcheck in rows:
        lines.append(f"random_mix model/random_mix {ready} {data_gap} {ch_gap} {cut} 0 {int(regcheck)} 0 0 registered")
    (folder / "run.cfg").write_text("\n".join(lines) + "\n")
    phases = ",".join(f"{ready}/{data_gap}/{ch_gap}" + (f"/cut{cut}" if cut else "") + ("/reg" if regcheck else "")
                      for ready, data_gap, ch_gap, cut, regcheck in rows)

    command = [str(ROOT / BINARIES[args.build]), f"+vecdir={folder}", f"+stall_seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    try:
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=args.timeout)
        log = run.stdout + run.stderr
        code = run.returncode
    except subprocess.TimeoutExpired as error:
        log = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = "timeout"
    (folder / "sim.log").write_text(log)
    found = SUMMARY.findall(log)
    if code == "timeout":
        result = "timeout"
    elif len(found) != 1:
        result = f"unparsed(rc={code})"
    else:
        passed, failed = (int(value) for value in found[0])
        result = "pass" if code == 0 and failed == 0 and passed > 0 else f"fail({passed}/{failed})"
    first = next((line.strip() for line in log.splitlines() if "FAIL" in line or "Assertion" in line or "%Error" in line), "")
    if result == "pass" and not args.keep:
        shutil.rmtree(folder / "model", ignore_errors=True)
    return seed, result, data_beats, llr_beats, ch_beats, phases, time.time() - start, first


def main(argv=None):
    parser = argparse.ArgumentParser(description="run random_mix on many seeds in the top-level testbench")
    parser.add_argument("--build", choices=sorted(BINARIES), default="full")
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=10)
    parser.add_argument("--minutes", type=float, default=0, help="stop starting seeds after this long")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default="build/soak")
    parser.add_argument("--keep", action="store_true", help="keep the vectors of passing seeds")
    args = parser.parse_args(argv)
    args.out = str(Path(args.out).resolve() / args.build)

    binary = ROOT / BINARIES[args.build]
    if not binary.exists():
        print(f"{binary} is missing, build the test first")
        return 2
    Path(args.out).mkdir(parents=True, exist_ok=True)
    table = open(Path(args.out) / "runs.tsv", "a")
    lock = threading.Lock()
    started = time.time()
    tally = {"pass": 0, "other": 0}

    def job(seed):
        if args.minutes and time.time() - started > 60 * args.minutes:
            return
        row = run_seed(args, seed)
        with lock:
            tally["pass" if row[1] == "pass" else "other"] += 1
            text = "\t".join(str(value) if not isinstance(value, float) else f"{value:.1f}" for value in row)
            table.write(f"{args.build}\t{text}\n")
            table.flush()
            print(f"{args.build} {text}", flush=True)

    with ThreadPoolExecutor(args.jobs) as pool:
        list(pool.map(job, range(args.first, args.first + args.count)))
    print(f"{tally['pass']} passed, {tally['other']} failed")
    return 0 if tally["other"] == 0 and tally["pass"] > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
