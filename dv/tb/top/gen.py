import argparse
import sys
import traceback
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

import numpy as np  # noqa: E402

from dv.model.pkg import DU_START, N_TONE, REDUCED_BUILD, RX8_BUILD  # noqa: E402

# cycles between a stream command and the next register access, so that the access sees the stream's
# events; after a channel set this covers the QR depth as well
SETTLE_AFTER_DATA = 16
SETTLE_AFTER_CHANNEL = 400
SETTLE_AFTER_DRAIN = 16


@dataclass
class Phase:
    source: str
    ready: str = "always"
    data_gap: int = 0
    ch_gap: int = 0
    cut: int = 0
    overlap: bool = False
    regcheck: bool = False
    hard: bool = False
    throughput: bool = False
    needs: str = "-"
    seed: int = 0


SCENARIOS = {
    "qpsk_ppdu": [Phase("qpsk_ppdu", regcheck=True, throughput=True)],
    "backpressure": [
        Phase("qpsk_ppdu", ready="random", data_gap=2),
        Phase("qpsk_ppdu", ready="single", data_gap=3, ch_gap=2),
        Phase("qpsk_ppdu", ready="long"),
        Phase("qpsk_ppdu", ready="boundary"),
    ],
    "gain_change": [Phase("gain_change", throughput=True)],
    "commit_in_apply": [Phase("commit_in_apply")],
    "reset": [
        Phase("qpsk_ppdu", ready="random", cut=6000),
        Phase("reset", overlap=True),
        Phase("qpsk_ppdu", cut=150),
        Phase("registers", overlap=True, regcheck=True),
    ],
    "registers": [Phase("registers")],
    "framing": [Phase("framing", ready="single")],
    "qam16": [Phase("qam16", throughput=True)],
    "qam64": [Phase("qam64", ready="single")],
    "qam4096": [Phase("qam4096", hard=True, throughput=True)],
    "far_point": [Phase("far_point")],
    "ru_switch": [Phase("ru_switch", ready="random", data_gap=1)],
    "identical_columns": [Phase("identical_columns")],
    "full_scale_columns": [Phase("full_scale_columns", regcheck=True)],
    "min_noise": [Phase("min_noise", ready="boundary")],
    "midamble_swap_frozen": [
        Phase("midamble_swap_frozen", ready="boundary"),
        Phase("midamble_swap_frozen", ready="long"),
    ],
    "commit_midamble": [Phase("commit_midamble", ready="boundary")],
    "idle_tables": [Phase("idle_tables", ready="random")],
    "noise_free_all": [Phase("noise_free_all", hard=True, throughput=True)],
    "ppdu_boundary": [Phase("ppdu_boundary"), Phase("ppdu_boundary", ready="boundary")],
    "deadline": [Phase("deadline", ready="stretch", needs="miss,meet,edge,overflow"), Phase("deadline", ready="long")],
    "framing_walk": [Phase("framing_walk"), Phase("framing_walk", ready="single")],
    "framing_random": [Phase("framing_random"), Phase("framing_random", ready="random", data_gap=2)],
    "short_sets_wait": [Phase("short_sets_wait", needs="held_by_channel,released_by_cut,slice_full")],
    "set_cut_running": [Phase("set_cut_running", needs="held_by_channel,released_by_cut")],
    "start_inside_fresh": [Phase("start_inside_fresh", needs="held_by_channel"), Phase("start_inside_fresh", ready="random")],
    "claim_meets_swap": [Phase("claim_meets_swap", needs="claim_behind_swap,slice_full")],
    "next_set_held": [Phase("next_set_held", needs="held_by_channel,slice_full")],
    "reduced_ppdu": [Phase("reduced_ppdu", ready="random", data_gap=1, regcheck=True)],
    "random_mix": [Phase("random_mix", ready="boundary", data_gap=2, ch_gap=1, seed=15)],
    "random_mix_reduced": [Phase("random_mix", ready="single", data_gap=1, ch_gap=1, seed=44),
                           Phase("random_mix", ready="long", seed=44)],
    "random_mix_soak": [Phase("random_mix")],
    "backpressure_rx8": [
        Phase("qpsk_ppdu", ready="random", data_gap=2),
        Phase("qpsk_ppdu", ready="single", data_gap=3, ch_gap=2),
    ],
    "midamble_swap_frozen_rx8": [Phase("midamble_swap_frozen", ready="boundary")],
    "random_mix_rx8": [Phase("random_mix", ready="single", data_gap=2, ch_gap=1, seed=15)],
    "ap_zero": [Phase("ap_zero")],
    "ap_random": [Phase("ap_random", ready="random", data_gap=1, needs="apriori_joined")],
    "ap_strong": [Phase("ap_strong", needs="apriori_joined")],
    "ap_saturation": [Phase("ap_saturation", ready="single", needs="apriori_joined")],
    # boundary stalls would hold back the PPDU-start beat that has to follow its COMMIT in the next cycle
    "ap_enable_switch": [Phase("ap_enable_switch", needs="apriori_early,apriori_met,held_by_apriori")],
    "ap_framing": [Phase("ap_framing", ready="single", data_gap=1,
                         needs="apriori_repeat,apriori_skip,apriori_early,apriori_met,held_by_apriori")],
    "ap_late": [Phase("ap_late", ready="boundary", needs="held_by_apriori")],
    "ap_fullrate": [Phase("ap_fullrate", needs="apriori_joined,full_rate")],
    "ap_late_reset": [
        Phase("ap_random", ready="random", cut=2500),
        Phase("ap_reset", overlap=True, needs="apriori_first_cycle"),
    ],
    "ap_timeout": [Phase("ap_timeout", needs="timeout_exact,apriori_flushed"),
                   Phase("ap_timeout", ready="single", data_gap=1, needs="apriori_flushed")],
    "ap_timeout_rx8": [Phase("ap_timeout", needs="timeout_exact,apriori_flushed")],
    "ap_timeout_reduced": [Phase("ap_timeout", needs="timeout_exact,apriori_flushed")],
    "ap_zero_reduced": [Phase("ap_zero")],
    "ap_random_reduced": [Phase("ap_random", ready="random", data_gap=1, needs="apriori_joined")],
    "ap_missing_tail_reduced": [Phase("ap_missing_tail", ready="single", data_gap=1, needs="apriori_joined")],
}

APRIORI_SCENARIOS = ["ap_zero", "ap_random", "ap_strong", "ap_saturation", "ap_enable_switch", "ap_framing", "ap_late",
                     "ap_late_reset", "ap_fullrate"]

# scenarios run by each test folder that shares this testbench
GROUPS = {
    "top_walk": ["framing_walk", "framing_random"],
    "top_ingress": ["short_sets_wait", "set_cut_running", "start_inside_fresh", "claim_meets_swap"],
    "top_reduced": ["reduced_ppdu", "random_mix_reduced", "ap_zero_reduced", "ap_random_reduced",
                    "ap_missing_tail_reduced", "ap_timeout_reduced"],
    "soak": ["random_mix_soak"],
}

# groups whose vectors come from the model at the reduced or the 8-chain build sizes
REDUCED_GROUPS = {"top_reduced"}
RX8_GROUPS = {"top_rx8"}
RX8_ONLY = ["backpressure_rx8", "midamble_swap_frozen_rx8", "random_mix_rx8", "ap_timeout_rx8"]
GROUPS["top"] = [name for name in SCENARIOS if name not in RX8_ONLY and not any(name in names for names in GROUPS.values())]
assert all(name in GROUPS["top"] for name in APRIORI_SCENARIOS)

# the corner cases and the acceptance runs again at eight chains, kept short enough for CI
GROUPS["top_rx8"] = [
    "qpsk_ppdu", "qam4096", "far_point", "ru_switch", "full_scale_columns", "min_noise", "reset", "registers",
] + RX8_ONLY + APRIORI_SCENARIOS

# groups checked under registered port readiness, whose TREADYs depend on no input of the same cycle
REGISTERED_GROUPS = {"top", "top_walk", "top_ingress", "top_reduced", "top_rx8"}


class Translation:
    """Turns the model's command list and beats into the testbench's stimulus files."""

    def __init__(self, folder, ch_lines, data_lines, ap_lines, llr_count):
        self.folder = folder
        self.ch_lines = [line.split() for line in ch_lines]
        self.data_lines = [line.split() for line in data_lines]
        self.ap_lines = [line.split() for line in ap_lines]
        self.llr_count = llr_count
        self.ch_items = []
        self.data_items = []
        self.ap_items = []
        self.apb_items = []
        self.emitted = 0
        self.in_symbol = False
        self.tone = 0
        self.drained = 0
        self.idle = 0
        self.settle = 0
        self.settle_next = None
        self.sync_id = 0
        self.meeting = 0
        self.meeting_id = 0
        self.meeting_sign = 1
        self.meeting_counts = {}
        self.ap_barrier = False

    def _lines(self, name):
        path = self.folder / name
        if not path.exists():
            raise FileNotFoundError(f"{path} is missing")
        return [line.split() for line in path.read_text().splitlines() if line.strip()]

    def _timing(self, port, waits=True):
        timing = {"gap": self.idle, "ch": 0, "data": 0, "apb": 0, "llr": self.drained if waits else 0, "sync": 0, "ap": 0}
        counts = {"ch": len(self.ch_items), "data": len(self.data_items), "apb": len(self.apb_items)}
        if self.meeting:
            timing["sync"] = self.meeting_sign * self.meeting_id
            counts = self.meeting_counts
            self.meeting -= 1
        for other in ("ch", "data", "apb"):
            if other != port and waits:
                timing[other] = counts[other]
        # the other ports wait for their own earlier items, so one item that waits for the a priori beats suffices
        if port != "ap" and self.ap_barrier:
            timing["ap"] = len(self.ap_items)
            self.ap_barrier = False
        if port == "apb":
            timing["gap"] += self.settle if self.settle_next is None else self.settle_next
            self.settle = 0
            self.settle_next = None
        self.idle = 0
        return timing

    def _emits(self, tuser, last):
        if (tuser >> DU_START) & 1:
            self.in_symbol = True
            self.tone = 0
        elif self.in_symbol:
            self.tone += 1
        else:
            return
        self.emitted += 1
        if last or self.tone == N_TONE - 1:
            self.in_symbol = False

    def channel(self, count):
        start = len(self.ch_items)
        if start + count > len(self.ch_lines):
            raise ValueError("the command list names more channel beats than ch_beats.hex holds")
        for n in range(count):
            timing = self._timing("ch") if n == 0 else None
            tuser, last, tdata = self.ch_lines[start + n]
            self.ch_items.append((timing, f"{int(tuser, 16)} {int(last, 16)} {tdata}"))
        self.settle = max(self.settle, SETTLE_AFTER_CHANNEL)

    def data(self, count):
        start = len(self.data_items)
        if start + count > len(self.data_lines):
            raise ValueError("the command list names more data beats than data_beats.hex holds")
        for n in range(count):
            timing = self._timing("data") if n == 0 else None
            tuser, last, tdata = self.data_lines[start + n]
            self._emits(int(tuser, 16), int(last, 16))
            self.data_items.append((timing, f"{tuser} {int(last, 16)} {tdata}"))
        self.settle = max(self.settle, SETTLE_AFTER_DATA)

    # a priori items follow each other only, unless they wait for the commands before them
    def apriori(self, count, gap, waits):
        start = len(self.ap_items)
        if start + count > len(self.ap_lines):
            raise ValueError("the command list names more a priori beats than ap_beats.hex holds")
        for n in range(count):
            timing = None
            if n == 0:
                timing = self._timing("ap", waits)
                timing["gap"] += gap
            tuser, last, keep, tdata = self.ap_lines[start + n]
            self.ap_items.append((timing, f"{tuser} {int(last, 16)} {keep} {tdata}"))

    def apb(self, op, address, wdata, strobe, rdata, mask, error, timing="0"):
        self.apb_items.append((self._timing("apb"), f"{op} {address} {wdata} {strobe} {rdata} {mask} {error} {timing}"))

    def run(self):
        for number, line in enumerate((self.folder / "apb.txt").read_text().splitlines()):
            words = line.split()
            if not words:
                continue
            command = words[0]
            if command == "channel":
                self.channel(int(words[1]))
            elif command == "data":
                self.data(int(words[1]))
            elif command == "apriori":
                self.apriori(int(words[1]), int(words[2]), bool(int(words[3])))
            elif command == "write":
                address, data, strobe, error = words[1:5]
                self.apb("W", address, data, strobe, "0", "0", error)
            elif command == "read":
                address, data, mask, error, timing = words[1:6]
                self.apb("R", address, "0", "0", data, mask, error, timing)
            elif command == "irq":
                self.apb("I", "0", words[2], "0", words[1], "1", "0")
            elif command == "settle":
                self.settle_next = int(words[1])
            elif command == "apriori_done":
                self.ap_barrier = True
            elif command == "drain":
                self.drained = self.emitted
                self.settle = max(self.settle, SETTLE_AFTER_DRAIN)
            elif command == "idle":
                self.idle += int(words[1])
            elif command in ("sync", "meet"):
                self.meeting_id += 1
                self.meeting = int(words[1])
                self.meeting_sign = 1 if command == "sync" else -1
                self.meeting_counts = {"ch": len(self.ch_items), "data": len(self.data_items),
                                       "apb": len(self.apb_items)}
            elif command == "end":
                break
            else:
                raise ValueError(f"apb.txt:{number + 1}: unknown command {command}")
        if len(self.ch_items) != len(self.ch_lines) or len(self.data_items) != len(self.data_lines) or \
                len(self.ap_items) != len(self.ap_lines):
            raise ValueError("the command list does not use every beat of the beat files")
        if self.emitted != self.llr_count:
            raise ValueError(f"{self.emitted} data beats emit, llr_expected.hex holds {self.llr_count} beats")
        starts = sum(1 for tuser, _, _ in self.data_lines if (int(tuser, 16) >> DU_START) & 1)
        for name in ("waits.txt", "ap_waits.txt"):
            if len(self._lines(name)) != len(self.data_lines):
                raise ValueError(f"{name} does not hold one line for each data beat")
        for beat, limit in self._lines("ap_timeouts.txt"):
            if not 0 <= int(beat) < len(self.data_lines) or int(limit) < 1024 or int(limit) & (int(limit) - 1):
                raise ValueError(f"ap_timeouts.txt names data beat {beat} with limit {limit}")
        if len(self._lines("deadlines.txt")) != starts:
            raise ValueError(f"deadlines.txt does not hold one line for each of the {starts} symbol starts")

    @staticmethod
    def _write(path, items):
        with open(path, "w") as stream:
            for timing, payload in items:
                timing = timing or {"gap": 0, "ch": 0, "data": 0, "apb": 0, "llr": 0, "sync": 0, "ap": 0}
                fields = (timing[key] for key in ("gap", "ch", "data", "apb", "llr", "sync", "ap"))
                stream.write(" ".join(str(value) for value in fields) + " " + payload + "\n")

    def write(self):
        self._write(self.folder / "ch_stim.txt", self.ch_items)
        self._write(self.folder / "data_stim.txt", self.data_items)
        self._write(self.folder / "apb_stim.txt", self.apb_items)
        self._write(self.folder / "ap_stim.txt", self.ap_items)


def check_equal_outputs(name, scenario):
    """Pairs of LLR beat runs that the scenario requires to be equal, such as the same symbol without a priori
    information and with every a priori byte 0."""
    for first, second in getattr(scenario, "equal_outputs", []):
        if len(first) != len(second):
            raise AssertionError(f"{name}: {len(first)} and {len(second)} llr beats where equal runs are required")
        for field in ("llr", "keep", "lane_valid", "no_channel", "tone"):
            differ = np.flatnonzero((getattr(first, field) != getattr(second, field)).reshape(len(first), -1).any(axis=1))
            if len(differ):
                tone = int(first.tone[differ[0]])
                raise AssertionError(f"{name}: {field} differs on {len(differ)} beats, first at tone {tone}, "
                                     f"although the a priori bytes are all 0")
        if not second.keep.any():
            raise AssertionError(f"{name}: the runs compared carry no llr at all")


def model_scenarios():
    try:
        from dv.model import scenarios
    except ImportError as error:
        print(f"the model has no scenario list: {error}")
        return {}
    return scenarios.SCENARIOS


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the top-level testbench's vectors")
    parser.add_argument("--scenario", default="all", help="comma-separated names, or all of the group")
    parser.add_argument("--group", default="top", choices=sorted(GROUPS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    if args.group in REDUCED_GROUPS and not REDUCED_BUILD:
        print(f"group {args.group} needs HSD_REDUCED_BUILD=1 in the environment")
        return 2
    if args.group in RX8_GROUPS and not RX8_BUILD:
        print(f"group {args.group} needs HSD_RX8_BUILD=1 in the environment")
        return 2

    names = GROUPS[args.group] if args.scenario == "all" else args.scenario.split(",")
    unknown = [name for name in names if name not in SCENARIOS]
    if unknown:
        print(f"unknown scenarios: {', '.join(unknown)}; known: {', '.join(SCENARIOS)}")
        return 2

    out = Path(args.out)
    (out / "model").mkdir(parents=True, exist_ok=True)
    available = model_scenarios()
    signed = {phase.source for name in names for phase in SCENARIOS[name] if phase.hard}
    written = {}
    lines = ["# scenario directory ready data_gap ch_gap cut overlap regcheck hard throughput needs"]
    for name in names:
        for phase in SCENARIOS[name]:
            if phase.source not in written:
                if phase.source not in available:
                    print(f"{name}: the model has no scenario {phase.source}")
                    written[phase.source] = None
                else:
                    # the beats go to the stimulus files only, and the sent bits where a phase checks signs
                    scenario = available[phase.source](phase.seed or args.seed)
                    check_equal_outputs(phase.source, scenario)
                    folder = scenario.write_files(out / "model", beats=False, signs=phase.source in signed)
                    llr_count = sum(len(beats) for beats in scenario.llr_beats)
                    translation = Translation(folder, *scenario.beat_lines(), llr_count)
                    translation.run()
                    translation.write()
                    written[phase.source] = folder.relative_to(out).as_posix()
                    print(f"{name}: {phase.source}, {len(translation.data_items)} data beats, "
                          f"{translation.llr_count} llr beats")
            directory = written[phase.source] or "-"
            hard = phase.hard and directory != "-"
            needs = [word for word in phase.needs.split(",") if word != "-"]
            if args.group in REGISTERED_GROUPS:
                needs.append("registered")
            if hard and not (out / directory / "sent_bits.hex").exists():
                print(f"{name}: the model wrote no sent_bits.hex for {phase.source}, so its sign check fails")
            lines.append(" ".join(str(value) for value in (
                name, directory, phase.ready, phase.data_gap, phase.ch_gap, phase.cut, int(phase.overlap),
                int(phase.regcheck), int(hard), int(phase.throughput), ",".join(needs) or "-")))
    (out / "run.cfg").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        sys.exit(1)
