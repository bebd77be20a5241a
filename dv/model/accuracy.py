import argparse
import json
import sys
import time
from pathlib import Path

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import numpy as np

from dv.model import detect, float_ref, qr
from dv.model import hsd_model as hm
from dv.model.pkg import LATENCY, N_RX, N_TONE
from dv.model.vectors import Scenario, unpack_llr

SCALE = 256.0
STREAMS = 4


class Trial:
    """One channel, symbol and noise draw per tone. The noise is scaled to the SNR asked for."""

    def __init__(self, modulation, tones, seed):
        rng = np.random.default_rng(seed)
        self.modulation = modulation
        self.tones = tones
        shape = (tones, N_RX, STREAMS)
        hc = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * SCALE / np.sqrt(2)
        self.h = np.clip(np.round(np.stack([hc.real, hc.imag], axis=-1)), -2048, 2047).astype(np.int64)
        self.hc = self.h[..., 0] + 1j * self.h[..., 1]
        points, labels = float_ref.stream_points(modulation)
        index = rng.integers(0, len(points), size=(tones, STREAMS))
        self.x = points[index]
        self.bits = labels[index]
        self.noise = (rng.standard_normal((tones, N_RX)) + 1j * rng.standard_normal((tones, N_RX))) / np.sqrt(2)
        self.clean = np.einsum("trc,tc->tr", self.hc, self.x)

    def at(self, snr_db):
        """Integer samples and the noise code for an SNR per receive antenna (Es/N0 with unit-energy streams)."""
        sigma2 = STREAMS * SCALE**2 / 10 ** (snr_db / 10)
        y = self.clean + self.noise * np.sqrt(sigma2)
        y_int = np.clip(np.round(np.stack([y.real, y.imag], axis=-1)), -2048, 2047).astype(np.int64)
        nv = np.full(self.tones, max(int(round(sigma2 / 16)), 1), dtype=np.int64)
        return y_int, nv

    def errors(self, llr):
        """Bit errors of LLR signs (T, 4, bits), a zero counts as an error."""
        width = self.bits.shape[2]
        llr = llr[:, :STREAMS, :width]
        decided = np.where(llr < 0, 1, np.where(llr > 0, 0, -1))
        return int((decided != self.bits).sum()), self.bits.size


def model_llr(trial, y_int, nv, ap_llr=None, ap_gain=0):
    """Extrinsic LLR bytes of the model, with a priori bytes (T, 4, 12) and gain_A codes where given."""
    records, _ = qr.qr(trial.h, nv)
    job = detect.ToneJob(records, y_int, 0, 0, np.arange(trial.tones) % N_TONE, trial.modulation, STREAMS, 0x100, 127, np.ones((trial.tones, 4), dtype=bool), None, ap_llr, ap_gain)
    return detect.detect(job).llr


def exhaustive_llr(trial, y_int, nv, ap_llr=None, ap_gain=0):
    ap = None if ap_llr is None else float_ref.apriori_natural(ap_llr, np.broadcast_to(ap_gain, (trial.tones,)))
    return float_ref.exhaustive_maxlog(trial.hc, y_int[..., 0] + 1j * y_int[..., 1], nv, trial.modulation, STREAMS, ap=ap)


def kbest_llr(trial, y_int, nv, ap_llr=None, ap_gain=0):
    ap = None if ap_llr is None else float_ref.apriori_natural(ap_llr, np.broadcast_to(ap_gain, (trial.tones,)))
    llr, _, _ = float_ref.kbest(trial.hc, y_int[..., 0] + 1j * y_int[..., 1], nv, trial.modulation, STREAMS, ap=ap)
    return llr


def ber(trial, snr_db, detector):
    y_int, nv = trial.at(snr_db)
    errors, total = trial.errors(detector(trial, y_int, nv))
    return errors / total


def find_snr(trial, detector, target=1e-3, low=10.0, high=40.0, steps=7, log=print):
    """SNR at which the detector's BER crosses the target, by bisection and a final log-linear step."""
    ber_low, ber_high = ber(trial, low, detector), ber(trial, high, detector)
    log(f"  search {low:.2f} dB: {ber_low:.3e}, {high:.2f} dB: {ber_high:.3e}")
    if not ber_high < target < ber_low:
        raise RuntimeError(f"target {target} not bracketed by {low} and {high} dB")
    for _ in range(steps):
        middle = 0.5 * (low + high)
        value = ber(trial, middle, detector)
        log(f"  search {middle:.2f} dB: {value:.3e}")
        if value > target:
            low, ber_low = middle, value
        else:
            high, ber_high = middle, value
    if ber_high == 0:
        return high
    fraction = (np.log10(ber_low) - np.log10(target)) / (np.log10(ber_low) - np.log10(ber_high))
    return low + fraction * (high - low)


CASES = {"qam16": hm.MOD_QAM16, "qam64": hm.MOD_QAM64, "qam1k": hm.MOD_QAM1K}
BER_LIMIT_16QAM = 1.6e-3

# SNR brackets of the search in dB, lower at eight chains for the receive diversity
SEARCH_RANGES = {
    4: {"qam16": (12.0, 30.0), "qam64": (18.0, 40.0), "qam1k": (26.0, 50.0)},
    8: {"qam16": (0.0, 20.0), "qam64": (6.0, 28.0), "qam1k": (14.0, 38.0)},
}
KBEST_MARGIN = 1.1


def write_vectors(trial, snr_db, folder, name):
    """Block-level stimulus of a trial, one channel set and one marked symbol per 4,096 tones. Returns the
    folder and the model's LLR beats."""
    y_int, nv = trial.at(snr_db)
    symbols = -(-trial.tones // N_TONE)
    scenario = Scenario(name)
    scenario.write(hm.A_GAIN, 0x100)
    scenario.write_ru([hm.ru_entry(0, True, True, STREAMS, (1, 2, 3, 4), (trial.modulation,) * 4)])
    scenario.commit()
    scenario.read(hm.A_LATENCY)
    for number in range(symbols):
        part = slice(number * N_TONE, (number + 1) * N_TONE)
        h = np.zeros((N_TONE, N_RX, STREAMS, 2), dtype=np.int64)
        y = np.zeros((N_TONE, N_RX, 2), dtype=np.int64)
        used = trial.h[part].shape[0]
        h[:used], y[:used] = trial.h[part], y_int[part]
        scenario.channel(hm.ChannelBeats.channel_set(h, nv[0]))
        scenario.data(hm.DataBeats.symbol(y, np.arange(N_TONE) >= used, mark=True, ppdu=number == 0))
    scenario.drain()
    return scenario.write_files(folder), scenario.outputs()


def read_beats(path):
    """Rows of TDATA, TKEEP, TUSER, TLAST (and the TUSER mask when the file has one)."""
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines()):
        fields = line.split()
        if not fields:
            continue
        if len(fields) not in (4, 5):
            raise ValueError(f"{path}:{number + 1}: {len(fields)} fields")
        rows.append([int(value, 16) for value in fields] + [-1] * (5 - len(fields)))
    return rows


def tone_llr(rows, tones, width):
    """LLRs (tones, 4, 12) of the first beats, one per tone in order. Raises when a beat is not that tone's or
    lacks a used LLR."""
    if len(rows) < tones:
        raise ValueError(f"{len(rows)} beats for {tones} tones")
    wanted = sum(((1 << width) - 1) << (12 * t) for t in range(STREAMS))
    llr = np.zeros((tones, 4, 12), dtype=np.int64)
    for n in range(tones):
        tdata, tkeep, tuser = rows[n][:3]
        if tuser & 0xFFF != n % N_TONE or tkeep & wanted != wanted:
            raise ValueError(f"beat {n} carries tone {tuser & 0xFFF} with TKEEP {tkeep:012x}, want tone {n % N_TONE}")
        llr[n] = unpack_llr(tdata)
    return llr


def compare_beats(expected, actual, limit=5):
    """Bit-for-bit comparison of every beat, TUSER under the model's mask. Returns differing LLRs, differing
    beats and the first few cases."""
    cases = []
    if len(expected) != len(actual):
        cases.append(f"{len(actual)} beats, the model emits {len(expected)}")
    llr_differ = beats_differ = 0
    for n, (want, got) in enumerate(zip(expected, actual)):
        tdata, tkeep, tuser, tlast, mask = want
        differ = int(np.count_nonzero(unpack_llr(tdata) != unpack_llr(got[0])))
        if differ or (tkeep, tuser & mask, tlast) != (got[1], got[2] & mask, got[3]):
            llr_differ += differ
            beats_differ += 1
            if len(cases) < limit:
                cases.append(f"beat {n} (tone {tuser & 0xFFF}): {differ} LLRs differ, TKEEP {got[1]:012x} want "
                             f"{tkeep:012x}, TUSER {got[2]:x} want {tuser:x}, TLAST {got[3]} want {tlast}")
    return llr_differ, beats_differ + abs(len(expected) - len(actual)), cases


def rule_text(name, reference):
    if name == "qam16":
        return f"at most {BER_LIMIT_16QAM:.1e}"
    return f"at most {KBEST_MARGIN} x {reference:.3e} = {KBEST_MARGIN * reference:.3e}"


def within_rule(name, measured, reference):
    limit = BER_LIMIT_16QAM if name == "qam16" else KBEST_MARGIN * reference
    return measured <= limit


def search(name, trial, args):
    """Operating SNR of a case and the reference BER there."""
    low, high = SEARCH_RANGES[N_RX][name]
    if name == "qam16":
        print(f"{name}: SNR search with exhaustive max-log, {trial.tones} tones")
        snr = args.snr if args.snr is not None else find_snr(trial, exhaustive_llr, low=low, high=high)
        reference = ber(trial, snr, exhaustive_llr)
        return snr, reference, ber(trial, snr, kbest_llr)
    print(f"{name}: SNR search with float K-best (K = 16), {trial.tones} tones")
    snr = args.snr if args.snr is not None else find_snr(trial, kbest_llr, low=low, high=high)
    reference = ber(trial, snr, kbest_llr)
    return snr, reference, reference


def run_model(name, trial, args):
    start = time.time()
    snr, reference, float_kbest = search(name, trial, args)
    if args.write:
        folder, beats = write_vectors(trial, snr, args.write, name)
        (folder / "run.json").write_text(json.dumps({
            "modulation": trial.modulation, "tones": trial.tones, "seed": args.seed + trial.modulation,
            "snr": snr, "reference": reference, "float_kbest": float_kbest}, indent=1) + "\n")
        (folder / "latency.txt").write_text(f"{LATENCY}\n")
        errors, total = trial.errors(beats.llr[:trial.tones])
        print(f"  stimulus and expected LLR beats in {folder}")
    else:
        errors, total = trial.errors(model_llr(trial, *trial.at(snr)))
    measured = errors / total
    ok = within_rule(name, measured, reference)
    print(f"  SNR {snr:.2f} dB: reference BER {reference:.3e}, float K-best {float_kbest:.3e}, "
          f"model {measured:.3e} ({rule_text(name, reference)}): {'pass' if ok else 'FAIL'}  [{time.time() - start:.0f} s]")
    return [ok]


def run_rtl(name, folder):
    """Checks of one case from the RTL's captured beats: the simulation's own verdict, the bit-for-bit match
    with the model and the BER figure."""
    print(f"{name}: RTL against the model in {folder}")
    try:
        setup = json.loads((folder / "run.json").read_text())
        status = (folder / "verilator.status").read_text().strip()
        expected = read_beats(folder / "llr_expected.hex")
        actual = read_beats(folder / "llr_rtl.hex")
    except (OSError, ValueError) as error:
        print(f"  {error}: FAIL")
        return [False, False]
    trial = Trial(setup["modulation"], setup["tones"], setup["seed"])
    llr_differ, beats_differ, cases = compare_beats(expected, actual)
    for case in cases:
        print(f"  {case}")
    matched = status == "pass" and beats_differ == 0
    print(f"  simulation {status}, {len(actual)} beats of {len(expected)}, {llr_differ} LLRs and {beats_differ} beats "
          f"differ from the model: {'pass' if matched else 'FAIL'}")
    width = trial.bits.shape[2]
    try:
        model_errors, total = trial.errors(tone_llr(expected, trial.tones, width))
        rtl_errors, _ = trial.errors(tone_llr(actual, trial.tones, width))
    except ValueError as error:
        print(f"  {error}: FAIL")
        return [matched, False]
    reference = setup["reference"]
    measured = rtl_errors / total
    ok = within_rule(name, measured, reference)
    print(f"  SNR {setup['snr']:.2f} dB, {total} bits: reference BER {reference:.3e}, float K-best "
          f"{setup['float_kbest']:.3e}, RTL {measured:.3e} ({rtl_errors} errors), model {model_errors / total:.3e} "
          f"({model_errors} errors), RTL {rule_text(name, reference)}: {'pass' if ok else 'FAIL'}")
    return [matched, ok]


def main(argv=None):
    parser = argparse.ArgumentParser(description="detection accuracy of the bit-true model or of the RTL")
    parser.add_argument("--tones", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--only", choices=list(CASES), action="append")
    parser.add_argument("--snr", type=float, help="skip the search and use this SNR")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--write", metavar="DIR", help="write stimulus and expected LLR beats, one folder per case")
    mode.add_argument("--rtl", metavar="DIR", help="check the LLR beats that the RTL wrote into the folders of --write")
    args = parser.parse_args(argv)
    verdicts = []
    for name in args.only or list(CASES):
        if args.rtl:
            verdicts += run_rtl(name, Path(args.rtl) / name)
        else:
            verdicts += run_model(name, Trial(CASES[name], args.tones, args.seed + CASES[name]), args)
    # the rtl pass that follows a write gives the run's verdict, so a write ends without one
    if args.write:
        return 0
    print(f"{sum(verdicts)} passed, {len(verdicts) - sum(verdicts)} failed")
    return 0 if verdicts and all(verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
