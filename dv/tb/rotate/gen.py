#!/usr/bin/env python3
"""Vectors for the rotate testbench: tone jobs and the rows and side record each one must give."""

import itertools
import sys
from math import isqrt
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model import detect  # noqa: E402
from dv.model import rotate as reference  # noqa: E402
from dv.model.record import Records  # noqa: E402
from dv.model.pkg import BITS_AXIS_MAX, LANE_LLR, N_LEVEL, N_OFFDIAG, N_RX, N_STREAM, N_TONE, R_W  # noqa: E402
from dv.tb.common.gen_util import Draws, Packer, arguments, put_llr_side, rnd  # noqa: E402

# a priori fields of a tone job: slot, gain_A (unsigned Q3.12), one byte per lane bit
AP_SLOT_W = 9
GAIN_A_W = 15
AP_PRODUCT_W = GAIN_A_W + 16
AP_TDATA_W = N_STREAM * LANE_LLR * 8

# width of a packed tone job
RECORD_W = 16 + 16 + 2 * N_STREAM + 32 * N_STREAM * N_RX + 2 * R_W * N_OFFDIAG + R_W * N_STREAM
JOB_W = AP_SLOT_W + GAIN_A_W + AP_TDATA_W + RECORD_W + 1 + 7 + 16 + N_STREAM + 2 + 3 * N_STREAM + 16 + 16 + 12 + 24 * N_RX
ROW_W = 5 + 24 + 24 + 48 * (N_STREAM - 1) + 17 + 8 * BITS_AXIS_MAX + AP_PRODUCT_W
SIDE_W = AP_SLOT_W + AP_PRODUCT_W + 1 + 1 + N_STREAM + 7 + 6 + 16 + 5 * N_LEVEL


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def pam_size(code):
    return [2, 2, 4, 8, 16, 32, 64, 64][code]


def energy(code):
    if code == 0:
        return 1.0
    size = pam_size(code)
    return 2.0 * (size * size - 1) / 3.0


# kmod as unsigned Q1.17, from the constellation energies
KMOD = [int(np.floor(2**17 / np.sqrt(energy(code)) + 0.5)) for code in range(8)]


def bl(value):
    return value.bit_length()


def nearest_seed(index):
    # the integer nearest to 2^21 / sqrt(i + 1/2), the largest y with (2y - 1)^2 (2i + 1) <= 2^45
    y = isqrt((1 << 43) // (2 * index + 1)) + 2
    while (2 * y - 1) ** 2 * (2 * index + 1) > 1 << 45:
        y -= 1
    return y


RSQRT_SEED = [0 if i < 64 else nearest_seed(i) for i in range(256)]
RSQRT_SQUARE = [rnd(seed * seed, 18) for seed in RSQRT_SEED]


def rsqrt(n, width):
    """(y, s, t) of the reciprocal square root of the QR arithmetic chapter."""
    assert 0 <= n < 1 << width and width % 2 == 0 and width >= 18
    t = (width - bl(n)) >> 1
    u = (n * 4**t) >> (width - 18)
    i = u >> 10
    y0 = RSQRT_SEED[i]
    q = RSQRT_SQUARE[i]
    p = u * q
    d = (1 << 18) - rnd(p, 16)
    y = y0 + rnd(y0 * d, 19)
    s = rnd(u * y, 17)
    return y, s, t


def inverse_reff(reff):
    """inv_r_eff from the rounded diagonal; reff = 0 gives mantissa 0 and the exponent 23 - 24 in five bits."""
    y, _, t = rsqrt(reff * reff, 48)
    return y >> 6, (23 - t) % 32


def bits_per_axis(code, imag):
    if code == 0:
        return 0 if imag else 1
    return pam_size(code).bit_length() - 1


def trig(angle):
    value = 16384.0 * np.array([np.cos(2 * np.pi * angle / 4096), np.sin(2 * np.pi * angle / 4096)])
    return [int(v) for v in np.sign(value) * np.floor(np.abs(value) + 0.5)]


def offdiag_index(row, col):
    return row * N_STREAM - row * (row + 1) // 2 + (col - row - 1)


def rotate_model(job):
    record = job["record"]
    angle = (job["phase"] * 256 + job["slope"] * (job["tone"] - N_TONE // 2)) % (1 << 24) >> 12
    cos_value, sin_value = trig(angle)
    overflow = False

    derotated = []
    for y_re, y_im in job["y"]:
        re, sat_re = sat(rnd(y_re * cos_value + y_im * sin_value, 10), 18)
        im, sat_im = sat(rnd(y_im * cos_value - y_re * sin_value, 10), 18)
        overflow |= sat_re or sat_im
        derotated.append((re, im))

    z = []
    for i in range(N_STREAM):
        sum_re = 0
        sum_im = 0
        for k in range(N_RX):
            q_re, q_im = record["qh"][i][k]
            y_re, y_im = derotated[k]
            sum_re += q_re * y_re - q_im * y_im
            sum_im += q_re * y_im + q_im * y_re
        re, sat_re = sat(rnd(sum_re, 10), 24)
        im, sat_im = sat(rnd(sum_im, 10), 24)
        overflow |= sat_re or sat_im
        z.append((re, im))

    # the reference model must give the same y', z and flag
    y_model, y_flag = reference.derotate([job["y"]], [job["phase"]], [job["slope"]], [job["tone"]])
    z_model, z_flag = reference.compute_z(np.array([record["qh"]], dtype=np.int64), y_model)
    assert y_model[0].tolist() == [list(pair) for pair in derotated], job
    assert z_model[0].tolist() == [list(pair) for pair in z], job
    assert bool(y_flag[0] or z_flag[0]) == overflow, job

    if job["no_channel"]:
        column_stream = list(range(N_STREAM))
    else:
        column_stream = list(record["perm"])
    column_mod = [job["modulation"][column_stream[j]] for j in range(N_STREAM)]

    reff_diag = [rnd(record["r_diag"][i] * KMOD[column_mod[i]], 11) for i in range(N_STREAM)]
    reff_off = {}
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            re, im = record["r_offdiag"][offdiag_index(i, j)]
            reff_off[(i, j)] = (rnd(re * KMOD[column_mod[j]], 11), rnd(im * KMOD[column_mod[j]], 11))
    # the scaled values fit their 24-bit fields without saturation
    assert all(0 <= value < 1 << 24 for value in reff_diag)
    assert all(-(1 << 23) <= part < 1 << 23 for pair in reff_off.values() for part in pair)

    inv_reff = [inverse_reff(value) for value in reff_diag]

    noise_mantissa, noise_exponent = record["inv_noise"]
    product = job["gain"] * noise_mantissa
    if product == 0:
        scale = (0, 0)
    else:
        shift = max(product.bit_length() - 16, 0)
        scale = (product >> shift, noise_exponent + 20 - shift)

    cfg = []
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        stream = column_stream[column]
        if stream <= job["streams_minus_one"]:
            bits = bits_per_axis(job["modulation"][stream], level % 2)
        else:
            bits = 0
        cfg.append((stream, bits))

    # the product is exact in 31 bits, and a tone without a channel carries none
    product = 0 if job["no_channel"] else job["ap_gain"] * record["noise_var"]
    assert 0 <= product < 1 << AP_PRODUCT_W

    # byte k of a level is bit b_k of its axis, the imaginary axis's bits follow the real axis's n bits
    ap_llr = []
    for level in range(N_LEVEL):
        stream, bits = cfg[level]
        lane = job["ap_llr"][stream]
        first = bits if level % 2 else 0
        ap_llr.append([lane[first + k] if k < bits else 0 for k in range(BITS_AXIS_MAX)])

    rows = []
    for level in range(N_LEVEL):
        column = N_STREAM - 1 - level // 2
        r_off = []
        for offset in range(N_STREAM - 1):
            col = column + 1 + offset
            r_off.append(reff_off[(column, col)] if col < N_STREAM else (0, 0))
        rows.append({
            "cfg": cfg[level],
            "z": z[column][level % 2],
            "r_diag": reff_diag[column],
            "r_off": r_off,
            "inv_r": inv_reff[column],
            "ap_llr": ap_llr[level],
            "ap_product": product,
        })

    side = {
        "ap_slot": job["ap_slot"],
        "ap_product": product,
        "overflow": int(overflow),
        "no_channel": job["no_channel"],
        "lane_valid": job["lane_valid"],
        "clip": job["clip"],
        "scale": scale,
        "cfg": cfg,
    }
    return rows, side


def pack_job(job):
    record = job["record"]
    p = Packer()
    p.put(job["ap_slot"], AP_SLOT_W)
    p.put(job["ap_gain"], GAIN_A_W)
    for t in reversed(range(N_STREAM)):
        for j in reversed(range(LANE_LLR)):
            p.put(job["ap_llr"][t][j], 8)
    p.put(record["noise_var"], 16)
    p.put(record["inv_noise"][1], 4)
    p.put(record["inv_noise"][0], 12)
    for j in reversed(range(N_STREAM)):
        p.put(record["perm"][j], 2)
    for i in reversed(range(N_STREAM)):
        for k in reversed(range(N_RX)):
            p.put(record["qh"][i][k][1], 16)
            p.put(record["qh"][i][k][0], 16)
    for k in reversed(range(N_OFFDIAG)):
        p.put(record["r_offdiag"][k][1], R_W)
        p.put(record["r_offdiag"][k][0], R_W)
    for i in reversed(range(N_STREAM)):
        p.put(record["r_diag"][i], R_W)
    p.put(job["no_channel"], 1)
    p.put(job["clip"], 7)
    p.put(job["gain"], 16)
    p.put(job["lane_valid"], N_STREAM)
    p.put(job["streams_minus_one"], 2)
    for j in reversed(range(N_STREAM)):
        p.put(job["modulation"][j], 3)
    p.put(job["slope"], 16)
    p.put(job["phase"], 16)
    p.put(job["tone"], 12)
    for r in reversed(range(N_RX)):
        p.put(job["y"][r][1], 12)
        p.put(job["y"][r][0], 12)
    assert p.width == JOB_W
    return p


def pack_result(rows, side):
    p = Packer()
    for level in reversed(range(N_LEVEL)):
        row = rows[level]
        p.put(row["cfg"][0], 2)
        p.put(row["cfg"][1], 3)
        p.put(row["z"], 24)
        p.put(row["r_diag"], 24)
        for offset in reversed(range(N_STREAM - 1)):
            p.put(row["r_off"][offset][1], 24)
            p.put(row["r_off"][offset][0], 24)
        p.put(row["inv_r"][1], 5)
        p.put(row["inv_r"][0], 12)
        for k in reversed(range(BITS_AXIS_MAX)):
            p.put(row["ap_llr"][k], 8)
        p.put(row["ap_product"], AP_PRODUCT_W)
    p.put(side["ap_slot"], AP_SLOT_W)
    p.put(side["ap_product"], AP_PRODUCT_W)
    put_llr_side(p, side, N_STREAM, N_LEVEL)
    assert p.width == N_LEVEL * ROW_W + SIDE_W
    return p


class Stimulus(Draws):

    def log_signed(self, bits):
        magnitude = self.integer(0, (1 << self.integer(0, bits - 1)) - 1)
        return -magnitude - self.integer(0, 1) if self.chance(0.5) else magnitude

    def recip(self):
        if self.chance(0.05):
            return (self.integer(0, 2047), self.integer(0, 15))
        return (self.integer(2048, 4095), self.integer(0, 15))

    def record(self, zero=False):
        if zero:
            return {
                "r_diag": [0] * N_STREAM,
                "r_offdiag": [(0, 0)] * N_OFFDIAG,
                "qh": [[(0, 0)] * N_RX for _ in range(N_STREAM)],
                "perm": [0] * N_STREAM,
                "inv_noise": (0, 0),
                "noise_var": 0,
            }
        if self.chance(0.9):
            perm = [int(v) for v in self.rng.permutation(N_STREAM)]
        else:
            perm = [self.integer(0, N_STREAM - 1) for _ in range(N_STREAM)]
        qh_bits = 16 if self.chance(0.2) else 15
        return {
            "r_diag": [max(1, self.integer(0, (1 << self.integer(1, R_W)) - 1)) for _ in range(N_STREAM)],
            "r_offdiag": [(self.log_signed(R_W), self.log_signed(R_W)) for _ in range(N_OFFDIAG)],
            "qh": [[(self.log_signed(qh_bits), self.log_signed(qh_bits)) for _ in range(N_RX)]
                   for _ in range(N_STREAM)],
            "perm": perm,
            "inv_noise": self.recip(),
            "noise_var": self.noise_var(),
        }

    def noise_var(self):
        if self.chance(0.1):
            return self.rng.choice([1, 2, 16384, 32768, 65535]).item()
        return self.integer(1, (1 << self.integer(1, 16)) - 1)

    def ap_gain(self):
        if self.chance(0.15):
            return self.rng.choice([0, 1, 2048, 4096, 32767]).item()
        return self.integer(0, (1 << GAIN_A_W) - 1)

    def ap_lanes(self):
        # a beat not joined carries zero bytes, the others draw the edges often
        if self.chance(0.2):
            return [[0] * LANE_LLR for _ in range(N_STREAM)]
        edges = [-128, -127, -1, 0, 1, 127]
        return [[self.rng.choice(edges).item() if self.chance(0.3) else self.integer(-128, 127)
                 for _ in range(LANE_LLR)] for _ in range(N_STREAM)]

    def sample(self):
        if self.chance(0.1):
            return (self.rng.choice([-2048, 2047]).item(), self.rng.choice([-2048, 2047]).item())
        return (self.log_signed(12), self.log_signed(12))

    def job(self, tone=None, phase=None, slope=None):
        no_channel = self.chance(0.05)
        streams_minus_one = self.integer(0, N_STREAM - 1)
        lane_valid = 0
        if self.chance(0.85):
            lane_valid = (1 << (streams_minus_one + 1)) - 1
        gain = self.integer(0, 65535)
        if self.chance(0.1):
            gain = self.rng.choice([0, 1, 256, 1024, 65535]).item()
        return {
            "record": self.record(zero=no_channel and self.chance(0.7)),
            "no_channel": int(no_channel),
            "clip": self.integer(0, 127),
            "gain": gain,
            "lane_valid": lane_valid,
            "streams_minus_one": streams_minus_one,
            "modulation": [self.integer(0, 7) for _ in range(N_STREAM)],
            "slope": self.log_signed(16) if slope is None else slope,
            "phase": self.integer(0, 65535) if phase is None else phase,
            "tone": self.integer(0, N_TONE - 1) if tone is None else tone,
            "y": [self.sample() for _ in range(N_RX)],
            "ap_slot": self.integer(0, (1 << AP_SLOT_W) - 1),
            "ap_gain": self.ap_gain(),
            "ap_llr": self.ap_lanes(),
        }


def build_jobs(stim, count):
    jobs = []

    # every angle once, tone by tone
    for tone in range(N_TONE):
        jobs.append(stim.job(tone=tone, phase=0, slope=4096))

    # extreme phases, slopes and tones
    for tone in (0, 1, 2047, 2048, 4094, 4095):
        for slope in (-32768, -1, 0, 1, 32767):
            for phase in (0, 1, 32768, 65535):
                jobs.append(stim.job(tone=tone, phase=phase, slope=slope))

    # every constellation and stream count
    for code in range(8):
        for streams_minus_one in range(N_STREAM):
            job = stim.job()
            job["modulation"] = [code] * N_STREAM
            job["streams_minus_one"] = streams_minus_one
            job["no_channel"] = 0
            job["record"] = stim.record()
            jobs.append(job)

    # diagonal edges at every constellation: zero, tiny, powers of two and the largest
    edges = [0, 1, 2, 3, 4, 15, 16, 17, (1 << R_W) - 1]
    edges += [v for k in range(5, R_W) for v in ((1 << k) - 1, 1 << k, (1 << k) + 1)]
    for code in range(8):
        for first in range(0, len(edges), N_STREAM):
            job = stim.job()
            job["modulation"] = [code] * N_STREAM
            job["no_channel"] = 0
            job["record"] = stim.record()
            job["record"]["r_diag"] = [edges[(first + i) % len(edges)] for i in range(N_STREAM)]
            jobs.append(job)

    # every seed table entry: at BPSK the diagonal scales by 64, and r in [2048, 4096) has index r^2 >> 16
    for first in range(64, 256, N_STREAM):
        job = stim.job()
        job["modulation"] = [0] * N_STREAM
        job["no_channel"] = 0
        job["record"] = stim.record()
        diagonal = []
        for index in range(first, first + N_STREAM):
            r = isqrt(index << 16)
            if (r * r) >> 16 < index:
                r += 1
            assert (r * r) >> 16 == index
            diagonal.append(r)
        job["record"]["r_diag"] = diagonal
        jobs.append(job)

    # z at both limits on every chain, the largest sums the adder tree can hold
    for row in range(N_STREAM):
        for sample in ((-2048, -2048), (2047, -2048)):
            job = stim.job(phase=0, slope=0)
            job["no_channel"] = 0
            job["record"] = stim.record()
            job["record"]["qh"][row] = [(-32768, -32768)] * N_RX
            job["y"] = [sample] * N_RX
            jobs.append(job)

    # the off-diagonal at the ends of its field at every constellation
    for code in range(8):
        job = stim.job()
        job["modulation"] = [code] * N_STREAM
        job["no_channel"] = 0
        job["record"] = stim.record()
        low = -(1 << (R_W - 1))
        job["record"]["r_offdiag"] = [(low, -low - 1) if k % 2 else (-low - 1, low) for k in range(N_OFFDIAG)]
        jobs.append(job)

    # the largest and smallest products, with and without a channel
    for gain in (0, 1, 4096, (1 << GAIN_A_W) - 1):
        for noise_var in (0, 1, 16384, 65535):
            for no_channel in (0, 1):
                job = stim.job()
                job["no_channel"] = no_channel
                job["record"] = stim.record()
                job["record"]["noise_var"] = noise_var
                job["ap_gain"] = gain
                jobs.append(job)

    # a byte of its own at every lane position, under every column order, constellation and stream count
    pattern = [[(-1) ** j * (16 * t + j + 1) for j in range(LANE_LLR)] for t in range(N_STREAM)]
    pattern[N_STREAM - 1][LANE_LLR - 1] = -128
    for order in itertools.permutations(range(N_STREAM)):
        for code in range(8):
            job = stim.job()
            job["modulation"] = [(code + t) % 8 for t in range(N_STREAM)]
            job["streams_minus_one"] = (code + order[0]) % N_STREAM
            job["no_channel"] = int(code == 7 and order[0] == 0)
            job["record"] = stim.record()
            job["record"]["perm"] = list(order)
            job["ap_llr"] = pattern
            jobs.append(job)

    while len(jobs) < count:
        jobs.append(stim.job())
    return jobs


def model_front(jobs, results):
    """Every row and side field against the reference model's detection front, all jobs at once.

    The model takes a tone without a channel with the zero record that the store gives it, so for such a tone
    only the a priori bytes (with its columns in stream order) and the zero product are compared."""
    count = len(jobs)
    records = Records(
        [job["record"]["r_diag"] for job in jobs],
        [job["record"]["r_offdiag"] for job in jobs],
        [job["record"]["qh"] for job in jobs],
        [job["record"]["perm"] for job in jobs],
        [job["record"]["inv_noise"] for job in jobs],
        [job["record"]["noise_var"] for job in jobs],
    )
    tone_job = detect.ToneJob(
        records,
        [job["y"] for job in jobs],
        [job["phase"] for job in jobs],
        [job["slope"] for job in jobs],
        [job["tone"] for job in jobs],
        [job["modulation"] for job in jobs],
        [job["streams_minus_one"] + 1 for job in jobs],
        [job["gain"] for job in jobs],
        [job["clip"] for job in jobs],
        [[bool(job["lane_valid"] >> t & 1) for t in range(N_STREAM)] for job in jobs],
        [bool(job["no_channel"]) for job in jobs],
        [job["ap_llr"] for job in jobs],
        [job["ap_gain"] for job in jobs],
    )
    front = detect.front(tone_job)
    columns = [[job["record"]["perm"] if not job["no_channel"] else list(range(N_STREAM))] for job in jobs]
    bits = np.array([[row["cfg"][1] for row in rows] for rows, _ in results], dtype=np.int64)
    ap_llr = detect.level_apriori(tone_job.ap_llr, np.array(columns, dtype=np.int64).reshape(count, N_STREAM), bits)
    compared = 0
    for index, (job, (rows, side)) in enumerate(zip(jobs, results)):
        assert [row["ap_llr"] for row in rows] == ap_llr[index].tolist(), (index, job)
        if job["no_channel"]:
            assert side["ap_product"] == 0, (index, job)
            continue
        compared += 1
        assert side["ap_product"] == int(front["ap_product"][index]), (index, job)
        assert [row["ap_llr"] for row in rows] == front["ap_llr"][index].tolist(), (index, job)
        assert bits[index].tolist() == front["bits"][index].tolist(), (index, job)
        assert side["scale"] == (int(front["scale_mantissa"][index]), int(front["scale_exponent"][index])), (index, job)
        for level, row in enumerate(rows):
            column = N_STREAM - 1 - level // 2
            assert row["z"] == int(front["z"][index, column, level % 2]), (index, level, job)
            assert row["r_diag"] == int(front["r_diag"][index, column]), (index, level, job)
            assert row["inv_r"] == (int(front["inv_mantissa"][index, column]),
                                    int(front["inv_exponent"][index, column])), (index, level, job)
            for offset, pair in enumerate(row["r_off"]):
                if column + 1 + offset < N_STREAM:
                    k = offdiag_index(column, column + 1 + offset)
                    assert list(pair) == front["r_off"][index, k].tolist(), (index, level, job)
    return compared


def main():
    args = arguments(__doc__, 7000)

    assert KMOD == [131072, 92682, 41449, 20225, 10053, 5019, 2509, 2509]

    stim = Stimulus(args.seed)
    jobs = build_jobs(stim, args.count)
    args.out.mkdir(parents=True, exist_ok=True)
    overflow = 0
    indices = set()
    exponents = set()
    worst = 0.0
    positions = set()
    products = 0
    results = [rotate_model(job) for job in jobs]
    compared = model_front(jobs, results)
    with open(args.out / "jobs.hex", "w") as job_file, open(args.out / "expect.hex", "w") as expect_file:
        for job, (rows, side) in zip(jobs, results):
            overflow += side["overflow"]
            products = max(products, side["ap_product"])
            for level, row in enumerate(rows):
                stream, bits = row["cfg"]
                first = bits if level % 2 else 0
                positions.update((stream, first + k) for k in range(bits) if row["ap_llr"][k] != 0)
            for row in rows:
                mantissa, exponent = row["inv_r"]
                exponents.add(exponent)
                if row["r_diag"]:
                    square = row["r_diag"] ** 2
                    indices.add((square * 4 ** ((48 - bl(square)) >> 1) >> 30) >> 10)
                    error = mantissa * 2.0**-(exponent + 12) * row["r_diag"] - 1
                    worst = max(worst, abs(error))
                    if row["r_diag"] >= 20:
                        assert 4 <= exponent <= 22
                else:
                    assert (mantissa, exponent) == (0, 31)
            job_file.write(f"{pack_job(job).value:x}\n")
            expect_file.write(f"{pack_result(rows, side).value:x}\n")
    (args.out / "count.txt").write_text(f"{len(jobs)}\n")
    assert worst < 2**-11 + 2.5e-5, worst
    assert indices == set(range(64, 256)), sorted(set(range(64, 256)) - indices)
    assert positions == {(t, j) for t in range(N_STREAM) for j in range(LANE_LLR)}, positions
    assert products == ((1 << GAIN_A_W) - 1) * 65535, products
    print(f"{len(jobs)} jobs, {overflow} with saturation, reciprocal exponents {sorted(exponents)}, "
          f"largest relative error {worst:.3g}, {compared} with a channel matched to the model's front")


if __name__ == "__main__":
    main()
