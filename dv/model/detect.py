import numpy as np

from dv.model import llr as llr_unit
from dv.model import rotate, search
from dv.model.pkg import BITS_AXIS_MAX, BITS_IM, BITS_RE, K_BEST, LANE_LLR, N_LEVEL, N_RX, N_STREAM

CHUNK = 4096


class ToneJob:
    """Everything a tone carries into detection, one row per tone."""

    def __init__(self, records, y, phase, slope, tone, modulation, streams, gain, clip, lane_valid, no_channel=None, ap_llr=None, ap_gain=None):
        count = len(records)
        self.records = records
        self.y = np.asarray(y, dtype=np.int64).reshape(count, N_RX, 2)
        self.phase = np.broadcast_to(np.asarray(phase, dtype=np.int64), (count,))
        self.slope = np.broadcast_to(np.asarray(slope, dtype=np.int64), (count,))
        self.tone = np.broadcast_to(np.asarray(tone, dtype=np.int64), (count,))
        self.modulation = np.broadcast_to(np.asarray(modulation, dtype=np.int64), (count, N_STREAM))
        self.streams = np.broadcast_to(np.asarray(streams, dtype=np.int64), (count,))
        self.gain = np.broadcast_to(np.asarray(gain, dtype=np.int64), (count,))
        self.clip = np.broadcast_to(np.asarray(clip, dtype=np.int64), (count,))
        self.lane_valid = np.broadcast_to(np.asarray(lane_valid, dtype=bool), (count, N_STREAM))
        self.no_channel = np.zeros(count, dtype=bool) if no_channel is None else np.asarray(no_channel, dtype=bool)
        # a priori bytes by original stream lane with TKEEP applied, and gain_A codes (Q3.12)
        ap_llr = np.zeros((count, N_STREAM, LANE_LLR)) if ap_llr is None else ap_llr
        self.ap_llr = np.broadcast_to(np.asarray(ap_llr, dtype=np.int64), (count, N_STREAM, LANE_LLR))
        self.ap_gain = np.broadcast_to(np.asarray(0 if ap_gain is None else ap_gain, dtype=np.int64), (count,))

    def __len__(self):
        return len(self.records)


class DetectResult:
    def __init__(self, count):
        self.llr = np.zeros((count, N_STREAM, LANE_LLR), dtype=np.int64)
        self.keep = np.zeros((count, N_STREAM, LANE_LLR), dtype=bool)
        self.overflow = np.zeros(count, dtype=bool)
        self.llr_saturated = np.zeros(count, dtype=bool)
        self.clipped = np.zeros(count, dtype=bool)
        self.unsorted = np.zeros(count, dtype=bool)
        self.best = np.zeros((count, 2 * N_STREAM), dtype=np.int64)
        self.best_metric = np.zeros(count, dtype=np.int64)

    @property
    def best_distance(self):
        return self.best_metric

    @property
    def saturated(self):
        return self.overflow | self.llr_saturated


def used_bytes(modulation, streams, lane_valid):
    """TKEEP pattern of the used LLR bytes of every lane (T, 4, 12)."""
    modulation = np.asarray(modulation, dtype=np.int64)
    count = BITS_RE[modulation] + BITS_IM[modulation]
    lanes = np.arange(N_STREAM)[None, :]
    keep = np.arange(LANE_LLR)[None, None, :] < count[:, :, None]
    return keep & (lanes < np.asarray(streams)[:, None])[:, :, None] & np.asarray(lane_valid)[:, :, None]


def level_apriori(ap_llr, perm, bits):
    """Bytes of every level's axis (T, 8, 6), 0 past its bits: lane perm[column], byte k or n + k."""
    tones = perm.shape[0]
    rows = np.arange(tones)
    out = np.zeros((tones, N_LEVEL, BITS_AXIS_MAX), dtype=np.int64)
    for level in range(N_LEVEL):
        stream = perm[:, search.level_column(level)]
        n = bits[:, level]
        for k in range(BITS_AXIS_MAX):
            byte = np.minimum(n * (level % 2) + k, LANE_LLR - 1)
            out[:, level, k] = np.where(k < n, ap_llr[rows, stream, byte], 0)
    return out


def front(job):
    """Derotation, z, scaled R, inverse diagonal, LLR scale, level bits and a priori setup of every tone."""
    records = job.records
    y_rot, derot_sat = rotate.derotate(job.y, job.phase, job.slope, job.tone)
    z, z_sat = rotate.compute_z(records.qh, y_rot)
    r_diag, r_off = rotate.scale_r(records, job.modulation)
    inv_m, inv_e = rotate.inv_r_eff(r_diag)
    scale_m, scale_e = rotate.llr_scale(job.gain, records.inv_noise)
    bits = search.level_bits(records, job.modulation, job.streams)
    ap_product = job.ap_gain * records.noise_var
    ap_rows = level_apriori(job.ap_llr, records.perm, bits)
    hard, weight = search.apriori_setup(ap_rows, ap_product[:, None], bits)
    return {
        "y_rot": y_rot,
        "z": z,
        "r_diag": r_diag,
        "r_off": r_off,
        "inv_mantissa": inv_m,
        "inv_exponent": inv_e,
        "scale_mantissa": scale_m,
        "scale_exponent": scale_e,
        "bits": bits,
        "ap_product": ap_product,
        "ap_llr": ap_rows,
        "hard": hard,
        "weight": weight,
        "tables": search.penalty_table(hard, weight, bits),
        "overflow": derot_sat | z_sat,
    }


def detect(job, k_best=K_BEST):
    count = len(job)
    result = DetectResult(count)
    for start in range(0, count, CHUNK):
        part = slice(start, min(start + CHUNK, count))
        sub = ToneJob(
            job.records.take(np.arange(part.start, part.stop)),
            job.y[part], job.phase[part], job.slope[part], job.tone[part], job.modulation[part],
            job.streams[part], job.gain[part], job.clip[part], job.lane_valid[part],
            job.no_channel[part], job.ap_llr[part], job.ap_gain[part],
        )
        setup = front(sub)
        tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"], setup["tables"], k_best)
        out = llr_unit.generate(
            tree, sub.records.perm, setup["bits"], setup["scale_mantissa"], setup["scale_exponent"], sub.clip, sub.lane_valid,
            sub.ap_llr, setup["ap_product"],
        )
        emits = out.keep.reshape(len(sub), -1).any(axis=1)

        # a channel-less tone keeps its used bytes with zero LLRs
        channel = ~sub.no_channel
        result.llr[part] = np.where(channel[:, None, None], out.llr, 0)
        result.keep[part] = np.where(channel[:, None, None], out.keep, used_bytes(sub.modulation, sub.streams, sub.lane_valid))
        result.overflow[part] = channel & emits & (setup["overflow"] | tree.b_saturated)
        result.llr_saturated[part] = channel & out.saturated
        result.clipped[part] = channel & out.clipped
        result.unsorted[part] = channel & tree.unsorted
        best = llr_unit.best_survivor(tree.metric, tree.valid)
        rows = np.arange(len(sub))
        result.best[part] = tree.paths[rows, best]
        result.best_metric[part] = tree.metric[rows, best]
    return result
