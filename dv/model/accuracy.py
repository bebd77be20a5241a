import argparse
import sys
import time
from pathlib import Path

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import numpy as np

from dv.model import detect, float_ref, qr
from dv.model import hsd_model as hm
from dv.model.pkg import N_TONE
from dv.model.vectors import Scenario, read_llr_file, unpack_llr

SCALE = 256.0
STREAMS = 4


class Trial:
    """One channel, symbol and noise draw per tone. The noise is scaled to the SNR asked for."""

    def __init__(self, modulation, tones, seed):
        rng = np.random.default_rng(seed)
        self.modulation = modulation
        self.tones = tones
        hc = (rng.standard_normal((tones, 4, 4)) + 1j * rng.standard_normal((tones, 4, 4))) * SCALE / np.sqrt(2)
        self.h = np.clip(np.round(np.stack([hc.real, hc.imag], axis=-1)), -2048, 2047).astype(np.int64)
        self.hc = self.h[..., 0] + 1j * self.h[..., 1]
        points, labels = float_ref.stream_points(modulation)
        index = rng.integers(0, len(points), size=(tones, STREAMS))
        self.x = points[index]
        self.bits = labels[index]
        self.noise = (rng.standard_normal((tones, 4)) + 1j * rng.standard_normal((tones, 4))) / np.sqrt(2)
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


def model_llr(trial, y_int, nv):
    records, _ = qr.qr(trial.h, nv)
    job = detect.ToneJob(records, y_int, 0, 0, np.arange(trial.tones) % N_TONE, trial.modulation, STREAMS, 0x100, 127, np.ones((trial.tones, 4), dtype=bool))
    return detect.detect(job).llr


def exhaustive_llr(trial, y_int, nv):
    return float_ref.exhaustive_maxlog(trial.hc, y_int[..., 0] + 1j * y_int[..., 1], nv, trial.modulation, STREAMS)


def kbest_llr(trial, y_int, nv):
    llr, _, _ = float_ref.kbest(trial.hc, y_int[..., 0] + 1j * y_int[..., 1], nv, trial.modulation, STREAMS)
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


def rtl_llr(path, tones):
    """LLRs of the first tones of a captured output file, skipping beats without kept bytes."""
    values = []
    for tdata, tkeep, _tuser, _tlast in read_llr_file(path):
        if tkeep:
            values.append(unpack_llr(tdata))
        if len(values) == tones:
            break
    return np.array(values)


def write_vectors(trial, snr_db, folder):
    """Block-level stimulus of a trial: one channel set and one symbol per 4,096 tones."""
    y_int, nv = trial.at(snr_db)
    symbols = -(-trial.tones // N_TONE)
    scenario = Scenario(f"accuracy_{hm.MOD_NAMES[trial.modulation]}")
    scenario.write(hm.A_GAIN, 0x100)
    scenario.write_ru([hm.ru_entry(0, True, True, STREAMS, (1, 2, 3, 4), (trial.modulation,) * 4)])
    scenario.commit()
    for number in range(symbols):
        part = slice(number * N_TONE, (number + 1) * N_TONE)
        h = np.zeros((N_TONE, 4, 4, 2), dtype=np.int64)
        y = np.zeros((N_TONE, 4, 2), dtype=np.int64)
        used = trial.h[part].shape[0]
        h[:used], y[:used] = trial.h[part], y_int[part]
        scenario.channel(hm.ChannelBeats.channel_set(h, nv[0]))
        scenario.data(hm.DataBeats.symbol(y, np.arange(N_TONE) >= used, mark=True, ppdu=number == 0))
    scenario.drain()
    return scenario.write_files(folder)


def main(argv=None):
    parser = argparse.ArgumentParser(description="detection accuracy of the bit-true model (or of captured RTL output)")
    parser.add_argument("--tones", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--only", choices=["qam16", "qam64", "qam1k"], action="append")
    parser.add_argument("--rtl", metavar="FILE", help="LLR beats captured from the RTL for the stimulus of --write")
    parser.add_argument("--snr", type=float, help="skip the search and use this SNR")
    parser.add_argument("--write", metavar="DIR", help="write the block-level stimulus at the SNR found")
    args = parser.parse_args(argv)
    cases = args.only or ["qam16", "qam64", "qam1k"]
    verdicts = []
    for name in cases:
        modulation = {"qam16": hm.MOD_QAM16, "qam64": hm.MOD_QAM64, "qam1k": hm.MOD_QAM1K}[name]
        trial = Trial(modulation, args.tones, args.seed + modulation)
        start = time.time()
        if name == "qam16":
            print(f"{name}: SNR search with exhaustive max-log, {args.tones} tones")
            snr = args.snr if args.snr is not None else find_snr(trial, exhaustive_llr, low=12.0, high=30.0)
            reference = ber(trial, snr, exhaustive_llr)
        else:
            print(f"{name}: SNR search with float K-best (K = 16), {args.tones} tones")
            low, high = (18.0, 40.0) if name == "qam64" else (26.0, 50.0)
            snr = args.snr if args.snr is not None else find_snr(trial, kbest_llr, low=low, high=high)
            reference = ber(trial, snr, kbest_llr)
        if args.write:
            print(f"  stimulus in {write_vectors(trial, snr, args.write)}")
        if args.rtl:
            errors, total = trial.errors(rtl_llr(args.rtl, args.tones))
            measured, source = errors / total, "RTL"
        else:
            measured, source = ber(trial, snr, model_llr), "model"
        float_kbest = ber(trial, snr, kbest_llr) if name == "qam16" else reference
        if name == "qam16":
            ok = measured <= 1.6e-3
            rule = "at most 1.6e-3"
        else:
            ok = measured <= 1.1 * reference
            rule = f"at most 1.1 x {reference:.3e}"
        print(f"  SNR {snr:.2f} dB: reference BER {reference:.3e}, float K-best {float_kbest:.3e}, {source} {measured:.3e} ({rule}): {'pass' if ok else 'FAIL'}  [{time.time() - start:.0f} s]")
        verdicts.append(ok)
    print(f"{sum(verdicts)} passed, {len(verdicts) - sum(verdicts)} failed")
    return 0 if all(verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
