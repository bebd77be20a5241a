import re
import sys
import tempfile
import time
import traceback
from pathlib import Path

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import numpy as np

from dv.model import accuracy, detect, float_ref, llr, pkg, qr, rotate, scenarios, search, vectors
from dv.model import hsd_model as hm
from dv.model.record import REC_W, Records, offdiag_index

TESTS = []
N_RX, N_STREAM, K_BEST, N_TONE, LANE_LLR = pkg.N_RX, pkg.N_STREAM, pkg.K_BEST, pkg.N_TONE, pkg.LANE_LLR

# constellations of the build, the reserved code only where 4096-QAM exists
MODS = hm.build_modulations()


def test(function):
    TESTS.append(function)
    return function


def random_channels(rng, count, low=20.0, high=600.0):
    scale = rng.uniform(low, high, size=(count, 1, 1))
    shape = (count, N_RX, N_STREAM)
    hc = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale
    return scenarios.to_ints(hc)


def clean_channel(rng, count, gain=1100.0):
    """One nonzero coefficient per row, every column alike, with a random phase: noise-free decoding is exact."""
    h = np.zeros((count, N_RX, N_STREAM), dtype=complex)
    for t in range(count):
        order = rng.permutation(N_RX) % N_STREAM
        h[t, np.arange(N_RX), order] = gain * np.exp(2j * np.pi * rng.random(N_RX))
    return scenarios.to_ints(h)


def symbol_job(records, y, modulation, streams=N_STREAM, gain=0x100, clip=127):
    count = len(records)
    return detect.ToneJob(records, y, 0, 0, np.arange(count) % N_TONE, modulation, streams, gain, clip, np.ones((count, N_STREAM), dtype=bool))


# package and conventions
@test
def package_tables_match():
    params, tables = pkg.read_package()
    assert tables["KMOD_TABLE"] == pkg.KMOD_TABLE, tables["KMOD_TABLE"]
    assert tables["IKMOD_TABLE"] == pkg.IKMOD_TABLE, tables["IKMOD_TABLE"]
    assert tables["GRAY_TABLE"] == pkg.GRAY_TABLE
    for name in (
        "LATENCY", "CH_TDATA_W", "DATA_TDATA_W", "DATA_TUSER_W", "LLR_TDATA_W", "LLR_TKEEP_W", "LLR_TUSER_W",
        "LU_SYMBOL", "LU_USER", "LU_LANE_VALID", "LU_RU_IDX", "LU_PPDU", "LU_NO_CHANNEL", "DU_PHASE", "DU_SLOPE",
        "DU_SYMBOL", "DU_PPDU_NUM", "SYMCNT_W",
        "Z_W", "REFF_W", "B_W", "PD_W", "D_FRAC", "SYM_W", "LLR_SCALE_BIAS", "INVR_EXP_W", "GAIN_W", "CLIP_W",
        "N_RX", "N_STREAM", "K_BEST", "N_TONE", "R_W", "NV_W",
        "PM_W", "GAIN_A_W", "GAIN_A_FRAC", "AP_PRODUCT_W", "AP_MAG_MAX", "WEIGHT_W", "WEIGHT_SHIFT", "APEN_W",
        "AP_SLOTS", "AP_SLOT_W", "AP_TDATA_W", "AP_TKEEP_W", "AP_TUSER_W", "AU_TONE", "AU_SYMBOL", "AU_PPDU", "PPDU_NUM_W",
        "INGRESS_DEPTH", "ENUM_DEPTH", "KBEST_DEPTH", "LLR_DEPTH", "STORE_MACRO_BUDGET",
    ):
        assert pkg.eval_package_int(params, name) == getattr(pkg, name), name
    assert pkg.eval_package_int(params, "SQR_DEPTH") == qr.SQR_DEPTH
    assert -(-2 * REC_W // 39) * -(-N_TONE // 2 // 2048) <= pkg.eval_package_int(params, "STORE_MACRO_BUDGET")
    assert pkg.LATENCY == (201 if pkg.REDUCED_BUILD else 361)
    assert (pkg.PM_SAT, pkg.PD_SAT) == ((1 << 50) - 1, (1 << 40) - 1) and pkg.APEN_W == 49 and pkg.WEIGHT_W == 46
    assert pkg.AP_PRODUCT_W == 31 and pkg.AP_SLOT_W == 9 and pkg.AP_TDATA_W == (64 if pkg.REDUCED_BUILD else 384)

    # the saturation values are all ones of their widths, and record_t has noise_var as its top field
    text = pkg._select_build((pkg.repo_root() / "rtl" / "hsd_pkg.sv").read_text())
    assert re.search(r"logic\s*\[PM_W-1:0\]\s*PM_SAT\s*=\s*'1;", text) and re.search(r"logic\s*\[PD_W-1:0\]\s*PD_SAT\s*=\s*'1;", text)
    body = re.search(r"typedef struct packed \{([^}]*)\}\s*record_t;", text).group(1)
    fields = re.findall(r"(\w+);", body)
    assert fields == ["noise_var", "inv_noise", "perm", "qh", "r_offdiag", "r_diag"], fields
    assert re.search(r"logic\s*\[NV_W-1:0\]\s*noise_var;", body)

    # the chain code, a nested conditional on N_RX
    text = pkg._select_build((pkg.repo_root() / "rtl" / "hsd_pkg.sv").read_text())
    expression = re.search(r"CHAINS_CODE\s*=\s*([^;]+);", text).group(1)
    cases = {int(count): int(code) for count, code in re.findall(r"N_RX\s*==\s*(\d+)\s*\?\s*\d+'d(\d+)", expression)}
    default = int(re.search(r":\s*\d+'d(\d+)\s*$", expression.strip()).group(1))
    assert cases.get(N_RX, default) == pkg.CHAINS_CODE == {2: 2, 4: 0, 8: 1}[N_RX], (expression, pkg.CHAINS_CODE)


@test
def rounding_conventions():
    assert pkg.rnd(-3, 1) == -1 and pkg.rnd(3, 1) == 2 and pkg.rnd(-1, 1) == 0 and pkg.rnd(5, 0) == 5
    assert pkg.rnd(-5, 2) == -1 and pkg.rnd(-6, 2) == -1 and pkg.rnd(-7, 2) == -2
    assert pkg.sat(200, 8) == 127 and pkg.sat(-200, 8) == -128 and pkg.usat(-1, 4) == 0 and pkg.usat(99, 4) == 15
    rng = np.random.default_rng(1)
    x = rng.integers(-(1 << 40), 1 << 40, size=2000)
    s = rng.integers(0, 30, size=2000)
    assert all(int(v) == pkg.rnd(int(a), int(b)) for v, a, b in zip(pkg.vrnd(x, s), x, s))
    values = np.concatenate([np.arange(0, 70), rng.integers(1, 1 << 52, size=2000), 1 << np.arange(52), (1 << np.arange(1, 52)) - 1])
    assert all(int(b) == pkg.bl(int(v)) for b, v in zip(pkg.vbl(values), values))


@test
def rotation_table():
    assert pkg.ROT_COS[0] == 16384 and pkg.ROT_SIN[0] == 0
    assert pkg.ROT_SIN[1024] == 16384 and pkg.ROT_COS[2048] == -16384 and pkg.ROT_SIN[3072] == -16384
    a = np.arange(1, 4096)
    assert np.array_equal(pkg.ROT_COS[a], pkg.ROT_COS[4096 - a]) and np.array_equal(pkg.ROT_SIN[a], -pkg.ROT_SIN[4096 - a])
    exact = 16384 * np.cos(2 * np.pi * np.arange(4096) / 4096)
    assert (np.abs(np.abs(exact) % 1 - 0.5) > 1e-6).all()


# qr
@test
def rsqrt_bounds_exhaustive():
    u = np.arange(1 << 16, 1 << 18, dtype=np.int64)
    y, s, t = qr.vrsqrt(u, 18)
    assert (t == 0).all()
    assert y.min() >= 1 << 17 and y.max() <= (1 << 18) - 6, (y.min(), y.max())
    assert s.min() >= 131069 and s.max() <= (1 << 18) - 1, (s.min(), s.max())
    i = u >> 10
    d = (1 << 18) - pkg.vrnd(u * qr.SQUARE_NP[i], 16)
    assert d.min() >= -2028 and d.max() <= 2032, (d.min(), d.max())
    relative = y * 2.0**-26 * np.sqrt(u.astype(float)) - 1
    assert relative.min() >= -2.5e-5 and relative.max() <= 7.6e-6, (relative.min(), relative.max())
    assert qr.rsqrt(0, 38)[:2] == (0, 0)
    for n in (1, 2, 3, 4096, (1 << 38) - 1, 123456789):
        y, s, t = qr.rsqrt(n, 38)
        assert abs(y * 2.0 ** (t - 36) * np.sqrt(n) - 1) < 3e-5 and abs(s * 2.0 ** (1 - t) / np.sqrt(n) - 1) < 3e-5


@test
def qr_vector_matches_scalar():
    rng = np.random.default_rng(2)
    h = random_channels(rng, 200)
    h[0] = 0
    h[1] = -2048
    h[2, :, :, :] = 2047
    h[3, :, 1] = h[3, :, 0]
    h[4, :, min(2, N_STREAM - 1)] = 0
    h[5] = rng.choice([-2048, 2047], size=(N_RX, N_STREAM, 2))
    nv = rng.integers(0, 1 << 16, size=200)
    nv[:6] = [0, 1, 0xFFFF, 0, 1, 0]
    a, flag_a = qr.qr_tones(h, nv)
    b, flag_b = qr.qr(h, nv)
    assert a.equal(b), a.mismatches(b)
    assert np.array_equal(flag_a, flag_b) and not flag_a.any()


@test
def qr_against_numpy():
    rng = np.random.default_rng(3)
    channels = []
    while len(channels) < 1000:
        hc = rng.standard_normal((N_RX, N_STREAM)) + 1j * rng.standard_normal((N_RX, N_STREAM))
        u, _, vh = np.linalg.svd(hc, full_matrices=False)
        singular = np.geomspace(1, 1 / 10 ** rng.uniform(0, 2), N_STREAM)
        hc = u @ np.diag(singular) @ vh
        channels.append(hc / np.abs(np.concatenate([hc.real, hc.imag])).max() * rng.uniform(200, 2047))
    h = scenarios.to_ints(np.array(channels))
    nv = rng.integers(0, 400, size=1000)
    records, overflow = qr.qr(h, nv)
    r_db, q_db = float_ref.qr_error_db(records, h, nv)
    assert r_db.max() < -50 and q_db.max() < -50, (r_db.max(), q_db.max())
    assert not overflow.any()
    assert (records.r_diag >= 16).all()
    # the order may differ from a float sort only on near ties of the downdated norms
    agree = (float_ref.sorted_order(float_ref.extended(h, nv)) == records.perm).all(axis=1).mean()
    assert agree >= 0.99, agree


@test
def qr_noise_recip():
    nv = np.arange(0, 1 << 16)
    records, _ = qr.qr(np.zeros((len(nv), N_RX, N_STREAM, 2), dtype=np.int64), nv)
    mantissa, exponent = records.inv_noise[:, 0], records.inv_noise[:, 1]
    assert tuple(records.inv_noise[0]) == (4095, 0) and tuple(records.inv_noise[1]) == (4095, 0)
    assert mantissa.min() >= 2048 and mantissa.max() <= 4095 and exponent.min() >= 0 and exponent.max() <= 15
    value = mantissa * 2.0 ** -(exponent + 12.0)
    relative = value * np.maximum(nv, 1) - 1
    assert relative.min() >= -(2**-11) - 5e-5 and relative.max() <= 1.6e-5, (relative.min(), relative.max())
    assert (records.r_diag >= 16).all()


@test
def qr_identical_columns_at_full_scale():
    # every coefficient -2048 - 2048j, and two equal columns among full-scale ones of other phases
    nv = np.array([0, 1, 2, 16, 1000, 0xFFFF])
    h = np.full((len(nv), N_RX, N_STREAM, 2), -2048, dtype=np.int64)
    mixed = h.copy()
    for column in range(2, N_STREAM):
        mixed[:, :, column] = [[2047, -2048], [-2048, 2047]][column % 2]
    mixed[:, ::2, 1] = mixed[:, ::2, 0] = [2047, 2047]
    for channel in (h, mixed):
        records, overflow = qr.qr(channel, nv)
        scalar, scalar_overflow = qr.qr_tones(channel, nv)
        assert records.equal(scalar) and not overflow.any() and not scalar_overflow.any()
        assert (np.abs(records.r_off) < 1 << (pkg.R_W - 1)).all() and (records.r_diag < 1 << pkg.R_W).all()
        values = [records.pack(t) for t in range(len(nv))]
        assert all(v < 1 << REC_W for v in values) and Records.unpack(values).equal(records)
    # R against NumPy on the same column order
    r_db, _ = float_ref.qr_error_db(records, mixed, nv)
    assert r_db.max() < -50, r_db.max()


@test
def rotation_tree_shape():
    steps = [len(qr.tree_nodes(step)) for step in range(1, qr.TREE_STEPS + 1)]
    assert steps == {2: [1], 4: [2, 1], 8: [4, 2, 1]}[N_RX]
    assert qr.SQR_DEPTH == {2: 122, 4: 122, 8: 134}[N_RX]
    assert (qr.ELEMENT_W, qr.NORM_W, pkg.R_W) == ((19, 35, 17) if N_RX == 8 else (18, 34, 16))
    # the largest legal column norm fits its format
    assert 256 * N_RX * 2 * 2048**2 + 4096 * 0xFFFF < 1 << qr.NORM_W


@test
def record_pack_roundtrip():
    # record_t of the package: 808 bits at four chains, 1,336 at eight, 228 at two chains and two streams
    assert REC_W == {2: 228, 4: 808, 8: 1336}[N_RX]
    assert -(-2 * REC_W // 39) == {2: 12, 4: 42, 8: 69}[N_RX]
    rng = np.random.default_rng(4)
    nv = rng.integers(0, 1000, size=20)
    nv[:2] = [0, 0xFFFF]
    records, _ = qr.qr(random_channels(rng, 20), nv)
    assert np.array_equal(records.noise_var, np.maximum(nv, 1))
    scalar, _ = qr.qr_tones(random_channels(np.random.default_rng(4), 3), nv[:3])
    assert np.array_equal(scalar.noise_var, np.maximum(nv[:3], 1))
    values = [records.pack(t) for t in range(20)]
    assert all(v < 1 << REC_W for v in values)
    assert Records.unpack(values).equal(records)
    assert values[0] & ((1 << pkg.R_W) - 1) == records.r_diag[0, 0]
    assert values[0] >> (REC_W - pkg.NV_W) == 1 and values[1] >> (REC_W - pkg.NV_W) == 0xFFFF
    assert (values[0] >> (REC_W - pkg.NV_W - 4)) & 15 == records.inv_noise[0, 1]

    # field positions of the record layout
    one = Records.empty(1)
    one.perm[:] = 0
    one.qh[0, 0, 0, 0] = -1
    one.r_off[0, 0, 1] = 1
    one.qh[0, N_STREAM - 1, N_RX - 1, 1] = 1
    qh_base = N_STREAM * pkg.R_W + pkg.N_OFFDIAG * 2 * pkg.R_W
    assert qh_base == {2: 64, 4: 256, 8: 272}[N_RX]
    last = qh_base + 32 * (N_RX * (N_STREAM - 1) + N_RX - 1) + 16
    value = one.pack(0)
    assert value == 0xFFFF << qh_base | 1 << (N_STREAM + 1) * pkg.R_W | 1 << last, hex(value)


# rotate
@test
def derotation_cases():
    rng = np.random.default_rng(5)
    y = rng.integers(-2048, 2048, size=(64, N_RX, 2))
    y[0] = -2048
    out, flag = rotate.derotate(y, 0, 0, np.arange(64))
    assert np.array_equal(out, 16 * y) and not flag.any()
    out, _ = rotate.derotate(y, 0x4000, 0, np.arange(64))
    assert np.array_equal(out[..., 0], 16 * y[..., 1]) and np.array_equal(out[..., 1], -16 * y[..., 0])
    # the slope term is zero at the centre tone N_TONE / 2
    centre = N_TONE // 2
    assert centre == (128 if pkg.REDUCED_BUILD else 2048)
    assert np.array_equal(rotate.rotation_index(0, 1, [centre, centre + 1, centre - 1, 0]), [0, 0, 4095, 4095])
    assert np.array_equal(rotate.rotation_index(0, 4096, [centre + 1, centre - 1]), [1, 4095])
    assert np.array_equal(rotate.rotation_index(0xFFFF, 0, [0]), [4095])
    angle = 2 * np.pi * 300 / 4096
    out, _ = rotate.derotate(y, 300 * 16, 0, np.arange(64))
    exact = (y[..., 0] + 1j * y[..., 1]) * 16 * np.exp(-1j * angle)
    assert np.abs(out[..., 0] + 1j * out[..., 1] - exact).max() < 2.5


@test
def z_and_scaling():
    rng = np.random.default_rng(6)
    records = Records.empty(32)
    records.qh[:, np.arange(N_STREAM), np.arange(N_STREAM), 0] = 16384
    y = rng.integers(-30000, 30000, size=(32, N_RX, 2))
    z, flag = rotate.compute_z(records.qh, y)
    assert np.array_equal(z, 16 * y[:, :N_STREAM]) and not flag.any()
    # exact sums over every chain, then one rounding
    qh = rng.integers(-32768, 32768, size=(32, N_STREAM, N_RX, 2))
    y_rot = rng.integers(-(1 << 15), 1 << 15, size=(32, N_RX, 2))
    z, _ = rotate.compute_z(qh, y_rot)
    for tone in range(4):
        for i in range(N_STREAM):
            terms = [complex(*qh[tone, i, k]) * complex(*y_rot[tone, k]) for k in range(N_RX)]
            real = sum(int(qh[tone, i, k, 0]) * int(y_rot[tone, k, 0]) - int(qh[tone, i, k, 1]) * int(y_rot[tone, k, 1]) for k in range(N_RX))
            imag = sum(int(qh[tone, i, k, 0]) * int(y_rot[tone, k, 1]) + int(qh[tone, i, k, 1]) * int(y_rot[tone, k, 0]) for k in range(N_RX))
            assert abs(sum(terms) - complex(real, imag)) < 1
            assert z[tone, i].tolist() == [pkg.sat(pkg.rnd(real, 10), pkg.Z_W), pkg.sat(pkg.rnd(imag, 10), pkg.Z_W)]

    records.qh[:, :, :, :] = 32767
    big, flag = rotate.compute_z(records.qh, np.full((32, N_RX, 2), 46000 * 4 // N_RX))
    assert flag.all() and (np.abs(big) <= 1 << 23).all() and (big[..., 1] == (1 << 23) - 1).all()

    one = Records.empty(1)
    kmod = pkg.KMOD_TABLE
    assert kmod[6] == 2509 and kmod[2] == 41449 and kmod[0] == 131072 and kmod[1] == 92682
    one.r_off[0, 0] = [-32768, 32767]
    if N_STREAM == 4:
        one.r_diag[0] = [123, 16, 1000, 65535]
        r_diag, r_off = rotate.scale_r(one, [[6, 6, 0, 1]])
        assert list(r_diag[0]) == [pkg.rnd(123 * 2509, 11), 20, 1000 * 64, pkg.rnd(65535 * 92682, 11)]
        assert list(r_off[0, 0]) == [pkg.rnd(-32768 * 2509, 11), pkg.rnd(32767 * 2509, 11)]
    else:
        one.r_diag[0] = [123, 16]
        r_diag, r_off = rotate.scale_r(one, [[0, 2]])
        assert list(r_diag[0]) == [123 * 64, 324]
        assert list(r_off[0, 0]) == [pkg.rnd(-32768 * 41449, 11), pkg.rnd(32767 * 41449, 11)]

    # reciprocal of the rounded diagonal, one case on python ints
    mantissa, exponent = rotate.inv_r_eff(r_diag)
    for column in range(N_STREAM):
        value = int(r_diag[0, column])
        y_value, _, t = qr.rsqrt(value * value, 48)
        assert (mantissa[0, column], exponent[0, column]) == (y_value >> 6, 23 - t)
    if N_STREAM == 4:
        assert exponent[0, 1] == 23 - (48 - pkg.bl(400)) // 2

    # a tone without a channel
    mantissa, exponent = rotate.inv_r_eff(np.array([[0, 20, 0, 1][:N_STREAM]]))
    assert mantissa[0].tolist()[::2] == [0] * (N_STREAM // 2) and exponent[0].tolist()[::2] == [31] * (N_STREAM // 2)
    assert exponent.max() < 1 << pkg.INVR_EXP_W


@test
def inv_r_eff_bounds_exhaustive():
    largest = pkg.rnd(65535 * max(pkg.KMOD_TABLE), 11)
    r_diag = np.arange(20, largest + 1, dtype=np.int64)
    mantissa, exponent = rotate.inv_r_eff(r_diag)
    assert mantissa.min() >= 2048 and mantissa.max() <= 4095
    assert exponent.min() >= 4 and exponent.max() <= 22, (exponent.min(), exponent.max())
    assert exponent.max() < 1 << pkg.INVR_EXP_W
    relative = mantissa * np.ldexp(1.0, -(exponent + 12)) * r_diag - 1
    assert np.abs(relative).max() < 2**-11 + 2.5e-5, (relative.min(), relative.max())


@test
def slice_lands_within_one_step():
    # with the spec reciprocal every corrected residual is within R, or the toward ray is empty
    rng = np.random.default_rng(7)
    r_diag = np.concatenate([np.arange(20, 4000), rng.integers(4000, 1 << 22, size=4000)])[:, None]
    mantissa, exponent = rotate.inv_r_eff(r_diag)
    for bits in range(1, 7):
        pam = 1 << bits
        centers = np.arange(-(pam + 2), pam + 3, 2)[None, :]
        offsets = np.array([-2, -1, 0, 1, 2])
        b = (centers[..., None] * r_diag[..., None] + offsets).reshape(len(r_diag), -1)
        b = np.concatenate([b, rng.integers(-(pam + 2), pam + 3, size=b.shape) * r_diag + rng.integers(-r_diag, r_diag + 1, size=b.shape)], axis=1)
        b = np.clip(b, -(1 << 25), (1 << 25) - 1)
        s0, e0 = search.center(b, r_diag, mantissa, exponent, bits)
        assert ((s0 % 2) == 1).all() and (np.abs(s0) <= pam - 1).all()
        edge = np.abs(s0 + 2 * np.sign(e0)) > pam - 1
        assert ((np.abs(e0) <= r_diag) | edge).all(), bits
        lists = search.child_lists(np.zeros_like(b[:300]), True, b[:300], r_diag[:300], mantissa[:300], exponent[:300], bits)
        assert not lists["unsorted"].any(), bits


@test
def llr_scale_cases():
    mantissa, exponent = rotate.llr_scale([0x400, 0, 1, 0xFFFF], np.array([[4095, 0], [4095, 0], [2048, 15], [4095, 0]]))
    assert (mantissa[0], exponent[0]) == (65520, 14)
    assert (mantissa[1], exponent[1]) == (0, 0)
    assert (mantissa[2], exponent[2]) == (2048, 35)
    p = 0xFFFF * 4095
    assert (mantissa[3], exponent[3]) == (p >> 12, 8) and pkg.bl(p) == 28
    assert exponent.max() < 1 << pkg.LLR_SCALE_EXP_W

    # gain 4 and nv 1: 4 / sigma^2 per LSB^2, distances in LSB^2/65536
    assert abs(65520 * 2.0**-34 / (4 / 16 / 65536) - 1) < 2**-11


# enumeration and selection
@test
def child_lists_follow_schnorr_euchner():
    # exact reciprocals and no a priori information: every center at every small PAM gives sorted, complete lists
    for bits in range(1, min(4, pkg.BITS_AXIS_MAX) + 1):
        pam = 1 << bits
        for r_diag in (1, 3, 7, 40, 1000):
            fitting = [(m, e) for e in range(32) for m in [int(round(2 ** (e + 12) / r_diag))] if 2048 <= m <= 4095]
            mantissa, exponent = fitting[0] if fitting else (4095, 0)
            b = np.arange(-(pam + 2) * r_diag, (pam + 2) * r_diag + 1)[:, None]
            lists = search.child_lists(np.zeros_like(b), True, b, r_diag, mantissa, exponent, bits)
            assert not lists["unsorted"].any(), (bits, r_diag)
            kept = min(pam, K_BEST)
            valid = lists["emitted_valid"]
            assert (valid.sum(axis=-1) == kept).all() and valid[..., :kept].all()
            got = lists["emitted_metric"][:, 0, :kept]
            assert (np.diff(got, axis=-1) >= 0).all()
            exact = np.sort(np.abs(b - r_diag * np.arange(-(pam - 1), pam, 2)[None, :]), axis=1)[:, :kept] ** 2
            assert np.array_equal(got, exact), (bits, r_diag)
            symbols = lists["emitted_symbol"][:, 0, :kept]
            assert np.array_equal(np.abs(b - r_diag * symbols) ** 2, exact)
            assert (np.abs(symbols) <= pam - 1).all() and (symbols % 2 == 1).all()


@test
def single_symbol_levels():
    lists = search.child_lists(np.array([[5]]), True, np.array([[-7]]), 3, 2048, 0, 0)
    assert lists["emitted_valid"].sum() == 1 and lists["emitted_symbol"][0, 0, 0] == 0 and lists["emitted_metric"][0, 0, 0] == 5 + 49
    assert lists["head_metric"][0, 0] == 5 + 49 and not lists["next_valid"][0, 0] and not lists["nearest_valid"][0, 0]
    assert lists["toward_count"][0, 0] == 0 and lists["away_count"][0, 0] == 0

    # a is limited to 2^20 before squaring, and |e0| >= 2^20 clamps E0 to PM_SAT
    b = np.array([[(1 << 20) - 1, 1 << 20, -(1 << 25)]])
    lists = search.child_lists(np.full((1, 3), 5), True, b, 20, 2048, 0, 0)
    assert lists["head_metric"].tolist() == [[5 + ((1 << 20) - 1) ** 2, pkg.PM_SAT, pkg.PM_SAT]]

    # far outside the largest PAM: a clamped slice, an empty toward ray and a saturated away ray
    r_diag = 1 << 15
    top = pkg.PAM_MAX - 1
    mantissa, exponent = rotate.inv_r_eff(np.array([r_diag]))
    lists = search.child_lists(np.array([[0]]), True, np.array([[(1 << 25) - 1]]), r_diag, mantissa[0], exponent[0], pkg.BITS_AXIS_MAX)
    assert lists["symbol"][0, 0] == top and lists["head_symbol"][0, 0] == top
    literal_e0 = (1 << 25) - 1 - top * r_diag
    assert lists["error"][0, 0] == literal_e0 and literal_e0 >= 1 << 20
    assert lists["head_metric"][0, 0] == pkg.PM_SAT and lists["next_metric"][0, 0] == pkg.PM_SAT
    assert lists["away_count"][0, 0] == min(top, K_BEST - 1) - 1 and lists["away_metric"][0, 0] == pkg.PM_SAT
    assert lists["toward_count"][0, 0] == 0


def literal_list(metric, b, r_diag, bits, setup=None, k_best=K_BEST):
    mantissa, exponent = (int(v[0]) for v in rotate.inv_r_eff(np.array([r_diag])))
    return search.ListState(metric, b, r_diag, mantissa, exponent, bits, setup, k_best)


def vector_list(metric, b, r_diag, bits, setup=None, k_best=K_BEST):
    mantissa, exponent = rotate.inv_r_eff(np.array([[r_diag]]))
    table = None
    if setup:
        table = search.penalty_table(np.array([setup["hard"]]), np.array([setup["weight"]]), np.array([bits]))
    lists = search.child_lists(np.array([[metric]]), True, np.array([[b]]), r_diag, mantissa, exponent, bits, table, k_best)
    return {name: int(np.asarray(value)[0, 0]) for name, value in lists.items() if name in search.CHILD_LIST_FIELDS}, lists


@test
def path_metric_beyond_forty_bits():
    # metrics above 2^40 stay exact, PM_SAT is sticky, and a saturated increment is an infinite one
    r_diag = 100
    state = literal_list(1 << 45, 110, r_diag, 2)
    assert state.nearest["metric"] == (1 << 45) + 100 and state.rays[0]["metric"] == (1 << 45) + 190**2
    assert state.rays[1]["metric"] == (1 << 45) + 210**2 and state.rays[1]["delta"] == 12 * r_diag**2 + 4 * r_diag * 10
    emitted = [state.emit() for _ in range(4)]
    assert emitted == [((1 << 45) + 100, 1), ((1 << 45) + 190**2, 3), ((1 << 45) + 210**2, -1), ((1 << 45) + 410**2, -3)]
    assert state.emit() is None
    compact, _ = vector_list(1 << 45, 110, r_diag, 2)
    assert compact["head_metric"] == (1 << 45) + 100 and compact["next_metric"] == (1 << 45) + 190**2

    # near the top the sums saturate at PM_SAT, and a saturated parent gives saturated children
    near_top = pkg.PM_SAT - 50
    assert literal_list(near_top, 110, r_diag, 2).nearest["metric"] == pkg.PM_SAT
    compact, lists = vector_list(pkg.PM_SAT, 110, r_diag, 2)
    assert (lists["emitted_metric"][0, 0, :4] == pkg.PM_SAT).all() and lists["emitted_valid"][0, 0, :4].all()
    assert search.metric_add(pkg.PM_SAT, -5) == pkg.PM_SAT and search.metric_add(3, -5) == 0
    assert search.madd(np.array([pkg.PM_SAT, 3, pkg.PM_SAT - 1]), np.array([-5, -5, 7])).tolist() == [pkg.PM_SAT, 0, pkg.PM_SAT]

    # R >= 2^20 makes both rays infinite and 8R^2 PD_SAT
    big = 1 << 20
    compact, lists = vector_list(0, 3 * big + 5, big, 3)
    assert int(lists["r2x8"][0, 0]) == pkg.PD_SAT and compact["head_metric"] == 25
    assert compact["next_metric"] == pkg.PM_SAT and compact["toward_delta"] == pkg.PD_SAT and compact["away_delta"] == pkg.PD_SAT
    state = literal_list(0, 3 * big + 5, big, 3)
    assert state.r2x8 == pkg.PD_SAT and state.emit() == (25, 3) and state.emit()[0] == pkg.PM_SAT

    # a ray whose increment reached PD_SAT gives PM_SAT from its next child on, even where the penalty falls
    r_diag = 1 << 18
    setup = search.setup_tone([0, 127], 1 << 20, 2)
    state = literal_list(0, -3 * r_diag + 5, r_diag, 2, setup)
    toward = state.rays[0]
    assert toward["count"] == 3 and state.rays[1]["count"] == 0 and toward["delta"] < pkg.PD_SAT
    assert toward["delta"] + state.r2x8 > pkg.PD_SAT
    emitted = [state.emit() for _ in range(4)]
    assert [symbol for _, symbol in emitted] == [-3, -1, 1, 3]
    assert emitted[2][0] < pkg.PM_SAT and emitted[3][0] == pkg.PM_SAT
    assert search.penalty_tone(3, setup) < search.penalty_tone(1, setup)
    _, lists = vector_list(0, -3 * r_diag + 5, r_diag, 2, setup)
    assert lists["emitted_metric"][0, 0, :4].tolist() == [m for m, _ in emitted]


@test
def three_ray_list_order():
    # 4-PAM, R = 100, b = 110: s0 = 1, e0 = 10, toward 3, away -1 then -3; gray labels 00 01 11 10 from -3 up
    def orders(weight0, weight1=0, hard=(0, 0)):
        setup = {"bits": 2, "hard": list(hard) + [0] * (pkg.BITS_AXIS_MAX - 2), "weight": [weight0, weight1] + [0] * (pkg.BITS_AXIS_MAX - 2)}
        state = literal_list(0, 110, 100, 2, setup)
        literal = []
        while (child := state.emit()) is not None:
            literal.append(child)
        compact, lists = vector_list(0, 110, 100, 2, setup)
        vector = [(int(m), int(s)) for m, s, v in zip(lists["emitted_metric"][0, 0], lists["emitted_symbol"][0, 0], lists["emitted_valid"][0, 0]) if v]
        assert vector == literal[: len(vector)] and len(vector) == min(4, K_BEST)
        return literal, compact

    # no a priori information: nearest, toward, away as release 1.1
    literal, compact = orders(0)
    assert literal == [(100, 1), (36100, 3), (44100, -1), (168100, -3)]
    assert compact["nearest_valid"] == 0 and compact["toward_count"] == 0 and compact["away_count"] == 2
    assert (compact["away_metric"], compact["away_delta"], compact["away_symbol"]) == (44100, 124000, -1)

    # b0 = 1 penalized: both away children come before the nearest symbol, which stays pending
    literal, compact = orders(10**6)
    assert literal == [(44100, -1), (168100, -3), (10**6 + 100, 1), (10**6 + 36100, 3)]
    assert (compact["head_metric"], compact["head_symbol"], compact["next_metric"], compact["next_symbol"]) == (44100, -1, 168100, -3)
    assert (compact["nearest_valid"], compact["nearest_metric"], compact["nearest_symbol"]) == (1, 10**6 + 100, 1)
    assert compact["away_count"] == 0 and compact["toward_count"] == 1
    assert (compact["toward_metric"], compact["toward_delta"], compact["toward_symbol"]) == (10**6 + 36100, 116000, 3)

    # ties: nearest before toward, toward before away
    literal, _ = orders(0, 36000)
    assert literal[:3] == [(36100, 1), (36100, 3), (80100, -1)]
    literal, _ = orders(8000, 0, (0, 1))
    assert literal[:3] == [(8100, 1), (44100, 3), (44100, -1)]

    # a ray step adds the weight of the one label bit that changes, signed by the hard bit
    literal, compact = orders(5000, 70000, (0, 1))
    penalty = {-3: 70000, -1: 0, 1: 5000, 3: 5000 + 70000}
    distance = {1: 100, 3: 36100, -1: 44100, -3: 168100}
    assert sorted(literal) == sorted((distance[s] + penalty[s], s) for s in distance)


def random_parents(rng, tones, parents, apriori=True):
    """Random parents and levels for the list and merge checks: metrics, validity, b, R, bits and setups."""
    metric = rng.integers(0, 1 << 44, size=(tones, parents))
    pick = rng.random((tones, parents))
    metric = np.where(pick < 0.1, 0, metric)
    metric = np.where((pick >= 0.1) & (pick < 0.15), pkg.PM_SAT, metric)
    metric = np.where((pick >= 0.15) & (pick < 0.2), pkg.PM_SAT - rng.integers(0, 1 << 30, size=(tones, parents)), metric)
    metric = np.where((pick >= 0.2) & (pick < 0.5), rng.integers(0, 1 << 24, size=(tones, parents)), metric)
    valid = rng.random((tones, parents)) < 0.85
    r_diag = np.exp(rng.uniform(np.log(2), np.log(1 << 23), size=tones)).astype(np.int64)
    r_diag[rng.random(tones) < 0.05] = (1 << 20) + rng.integers(0, 1 << 22)
    bits = rng.integers(0, pkg.BITS_AXIS_MAX + 1, size=tones)
    pam = 1 << bits
    centre = rng.integers(-(pam + 2), pam + 3)[:, None] * r_diag[:, None]
    b = centre + (rng.standard_normal((tones, parents)) * r_diag[:, None] * rng.uniform(0.1, 3, size=(tones, 1))).astype(np.int64)
    b[rng.random((tones, parents)) < 0.05] = rng.choice([-(1 << 25), (1 << 25) - 1])
    b = np.clip(b, -(1 << 25), (1 << 25) - 1)
    ap_bytes = rng.integers(-128, 128, size=(tones, pkg.BITS_AXIS_MAX))
    ap_bytes[rng.random((tones, pkg.BITS_AXIS_MAX)) < 0.2] = 0
    scale = (r_diag.astype(float) ** 2 / 256 / 127 * rng.uniform(0, 8, size=tones)).astype(np.int64)
    product = np.minimum(np.where(rng.random(tones) < 0.1, rng.integers(0, 1 << 31, size=tones), scale), (1 << 31) - 1)
    if not apriori:
        product[:] = 0
    hard, weight = search.apriori_setup(ap_bytes, product, bits)
    setups = [search.setup_tone(ap_bytes[t].tolist(), int(product[t]), int(bits[t])) for t in range(tones)]
    assert all(setups[t]["weight"] == weight[t].tolist() and setups[t]["hard"] == hard[t].tolist() for t in range(tones))
    table = search.penalty_table(hard, weight, bits)
    return metric, valid, b, r_diag, bits, table, setups


@test
def child_list_form_matches_literal_lists():
    # child_list_t and the emission order of the vectorized lists against the list stepped front by front
    rng = np.random.default_rng(31)
    tones, parents = 400, 4
    metric, valid, b, r_diag, bits, table, setups = random_parents(rng, tones, parents)
    mantissa, exponent = rotate.inv_r_eff(r_diag)
    lists = search.child_lists(metric, valid, b, r_diag[:, None], mantissa[:, None], exponent[:, None], bits[:, None], table)
    literal = {name: np.zeros((tones, parents), dtype=np.int64) for name in search.CHILD_LIST_FIELDS}
    reordered = 0
    for t in range(tones):
        for p in range(parents):
            args = (int(metric[t, p]), int(b[t, p]), int(r_diag[t]), int(mantissa[t]), int(exponent[t]), int(bits[t]), setups[t])
            state = search.ListState(*args)
            compact = state.compact(bool(valid[t, p]))
            for name in search.CHILD_LIST_FIELDS:
                literal[name][t, p] = compact[name]
            if not valid[t, p]:
                continue
            again = search.ListState(*args)
            children = [child for child in (again.emit() for _ in range(K_BEST)) if child is not None]
            count = int(lists["emitted_valid"][t, p].sum())
            got = list(zip(lists["emitted_metric"][t, p, :count].tolist(), lists["emitted_symbol"][t, p, :count].tolist()))
            assert got == children, (t, p, got, children)
            reordered += any(m1 > m2 for (m1, _), (m2, _) in zip(children, children[1:]))
    assert not search.child_list_mismatches(literal, lists)
    assert not search.child_list_mismatches(lists, literal)
    assert reordered > (20 if K_BEST > 4 else 5), reordered

    # the mask leaves the unspecified fields out and keeps the specified ones
    changed = {name: np.array(value) for name, value in literal.items()}
    changed["head_metric"] = np.where(changed["valid"] == 0, 12345, changed["head_metric"])
    changed["next_symbol"] = np.where(changed["next_valid"] == 0, 99, changed["next_symbol"])
    changed["toward_delta"] = np.where(changed["toward_count"] == 0, 7, changed["toward_delta"])
    assert not search.child_list_mismatches(literal, changed)
    changed["away_count"] = changed["away_count"] + (changed["valid"] == 1)
    assert search.child_list_mismatches(literal, changed) == {"away_count": int(valid.sum())}


@test
def merge_matches_literal_steps():
    # the vectorized merge against K literal merge steps, and without a priori information the K least children sorted
    rng = np.random.default_rng(32)
    for apriori in (True, False):
        tones = 600 if K_BEST > 4 else 2000
        metric, valid, b, r_diag, bits, table, setups = random_parents(rng, tones, K_BEST, apriori)
        mantissa, exponent = rotate.inv_r_eff(r_diag)
        lists = search.child_lists(metric, valid, b, r_diag[:, None], mantissa[:, None], exponent[:, None], bits[:, None], table)
        parent, symbol, merged, merged_valid = search.merge(lists)
        unsorted = 0
        for t in range(tones):
            entries = []
            everything = []
            for p in range(K_BEST):
                args = (int(metric[t, p]), int(b[t, p]), int(r_diag[t]), int(mantissa[t]), int(exponent[t]), int(bits[t]), setups[t])
                state = search.ListState(*args)
                entries.append((bool(valid[t, p]), state.compact(bool(valid[t, p])), state))
                if valid[t, p]:
                    full = search.ListState(*args)
                    position = 0
                    while (child := full.emit()) is not None:
                        everything.append((child[0], p, position, child[1]))
                        position += 1
            steps = search.merge_lists(entries)
            assert [s[0] for s in steps] == merged_valid[t].tolist(), t
            for rank, (ok, index, value, sym) in enumerate(steps):
                if ok:
                    assert (index, value, sym) == (parent[t, rank], merged[t, rank], symbol[t, rank]), (t, rank)
            survivors = [(value, index, sym) for ok, index, value, sym in steps if ok]
            unsorted += any(a[0] > c[0] for a, c in zip(survivors, survivors[1:]))
            if not apriori:
                least = [(value, p, sym) for value, p, _, sym in sorted(everything)[:K_BEST]]
                assert survivors == least, t
        assert (unsorted > 5) if apriori else unsorted == 0, unsorted


@test
def kbest_matches_literal_merge():
    rng = np.random.default_rng(8)
    count = 150
    for modulation in MODS:
        h = random_channels(rng, count)
        nv = rng.integers(0, 300, size=count)
        records, _ = qr.qr(h, nv)
        x = scenarios.random_symbols(rng, modulation, N_STREAM, count)
        y = scenarios.received(rng, h, x, 30.0)
        y[: count // 3] = rng.integers(-2048, 2048, size=(count // 3, N_RX, 2))
        streams = rng.integers(1, N_STREAM + 1, size=count)
        mods = np.full((count, N_STREAM), modulation)
        mods[count // 2 :] = np.array(MODS)[rng.integers(0, len(MODS), size=(count - count // 2, N_STREAM))]
        job = detect.ToneJob(records, y, 0, 0, np.arange(count), mods, streams, 256, 127, np.ones((count, N_STREAM), dtype=bool))
        setup = detect.front(job)
        tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"])
        assert not tree.unsorted.any(), (modulation, int(tree.unsorted.sum()))
        for t in range(count):
            literal = search.search_tone(
                setup["z"][t].tolist(), setup["r_diag"][t].tolist(), setup["r_off"][t].tolist(),
                setup["inv_mantissa"][t].tolist(), setup["inv_exponent"][t].tolist(), setup["bits"][t].tolist(),
            )
            assert tree.valid[t, : len(literal)].all() and not tree.valid[t, len(literal) :].any()
            for rank, (distance, path) in enumerate(literal):
                assert distance == tree.distance[t, rank] and path == tree.paths[t, rank].tolist(), (modulation, t, rank)
        assert (np.diff(np.where(tree.valid, tree.metric, pkg.PM_SAT + 1), axis=1) >= 0).all()


@test
def enumerator_order_holds_at_every_constellation():
    # the property the formal proof states, on the spec's own reciprocal and scaled diagonal
    rng = np.random.default_rng(9)
    count = 4096
    failures = []
    for modulation in [code for code in MODS if 1 <= code <= 6]:
        h = random_channels(rng, count, 20.0, 300.0)
        records, _ = qr.qr(h, np.zeros(count, dtype=np.int64))
        x = scenarios.random_symbols(rng, modulation, N_STREAM, count)
        y = scenarios.received(rng, h, x)
        result = detect.detect(symbol_job(records, y, modulation))
        if result.unsorted.any():
            failures.append((pkg.MOD_NAMES[modulation], int(result.unsorted.sum())))
    assert not failures, f"child lists out of order (tones of {count}): {failures}"


# llrs
@test
def llr_rules():
    rng = np.random.default_rng(10)
    count = 2000
    for modulation in [code for code in (0, 1, 2, 3, 6) if code in MODS]:
        h = random_channels(rng, count)
        nv = rng.integers(0, 2000, size=count)
        records, _ = qr.qr(h, nv)
        y = scenarios.received(rng, h, scenarios.random_symbols(rng, modulation, N_STREAM, count), 40.0)
        streams = rng.integers(1, N_STREAM + 1, size=count)
        gain = rng.integers(0, 1 << 16, size=count)
        clip = rng.integers(0, 128, size=count)
        job = detect.ToneJob(records, y, 0, 0, np.arange(count), modulation, streams, gain, clip, np.ones((count, N_STREAM), dtype=bool))
        setup = detect.front(job)
        tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"])
        out = llr.generate(tree, records.perm, setup["bits"], setup["scale_mantissa"], setup["scale_exponent"], clip, job.lane_valid)
        kept = out.llr[out.keep]
        assert (kept != 0).all() and (kept >= -127).all() and (kept <= 127).all()
        assert (out.llr[~out.keep] == 0).all()
        width = pkg.BITS_RE[modulation] + pkg.BITS_IM[modulation]
        expected_keep = (np.arange(LANE_LLR)[None, None, :] < width) & (np.arange(N_STREAM)[None, :, None] < streams[:, None, None])
        assert np.array_equal(out.keep, expected_keep)

        # sign follows the best candidate's label bit
        for level in range(pkg.N_LEVEL):
            column = search.level_column(level)
            stream = records.perm[:, column]
            bits = setup["bits"][:, level]
            offset = setup["bits"][:, level - 1] if level % 2 else 0
            for k in range(int(bits.max(initial=0))):
                rows = np.flatnonzero(k < bits)
                bit = llr.label_bit(tree.paths[rows, 0, level], bits[rows], k)
                value = out.llr[rows, stream[rows], (offset + k) if np.isscalar(offset) else offset[rows] + k]
                assert np.array_equal(value < 0, bit == 1)


@test
def llr_magnitude_and_clip():
    # the real axis of sorted column 0, which is original stream 0, with 16-QAM
    level = pkg.N_LEVEL - 2
    tree = search.TreeResult(
        np.array([[100, 150, 5000, 0] + [0] * (K_BEST - 4)]),
        np.array([[True, True, True, False] + [False] * (K_BEST - 4)]),
        np.zeros((1, K_BEST, pkg.N_LEVEL), dtype=np.int64),
        np.zeros(1, dtype=bool),
        np.zeros(1, dtype=bool),
    )
    tree.paths[0, :3, level] = [-1, 1, 3]
    bits = np.zeros((1, pkg.N_LEVEL), dtype=np.int64)
    bits[0, level] = 2
    perm = np.arange(N_STREAM)[None, :]
    mantissa, exponent = np.array([1 << 15]), np.array([0])
    lanes = np.ones((1, N_STREAM), dtype=bool)

    # b0 of -1 (gray 01) is 0 and of 1 (gray 11) is 1, so survivor 1 is the counter-hypothesis
    out = llr.generate(tree, perm, bits, mantissa, exponent, np.array([0]), lanes)
    assert out.llr[0, 0, 0] == pkg.rnd(50 * (1 << 15), 20) == 2

    # b1 is 1 for -1 and 1, and 0 for 3 (gray 10): survivor 2, saturated
    assert out.llr[0, 0, 1] == -127 and out.saturated[0] and not out.clipped[0]
    assert out.keep[0, 0, :2].all() and not out.keep[0, 0, 2:].any() and not out.keep[0, 1:].any()

    # no counter-hypothesis gives the clip value, 0 read as 1
    tree.valid[0, 1:] = False
    out = llr.generate(tree, perm, bits, mantissa, exponent, np.array([0]), lanes)
    assert out.llr[0, 0, 0] == 1 and out.llr[0, 0, 1] == -1 and out.clipped[0] and not out.saturated[0]
    out = llr.generate(tree, perm, bits, mantissa, exponent, np.array([77]), lanes)
    assert out.llr[0, 0, 0] == 77 and out.llr[0, 0, 1] == -77
    small = llr.magnitude(np.array([0, 1, 3, 1 << 30]), np.array([1 << 15]), np.array([0]))
    assert list(small[0]) == [1, 1, 1, 127] and list(small[1]) == [False, False, False, True]


def random_trees(rng, tones, apriori=True):
    """Survivor sets with unsorted, tied and saturated metrics, and their side information."""
    metric = rng.integers(0, 1 << 49, size=(tones, K_BEST))
    pick = rng.random((tones, K_BEST))
    metric = np.where(pick < 0.3, rng.integers(0, 1 << 20, size=(tones, K_BEST)), metric)
    metric = np.where((pick >= 0.3) & (pick < 0.4), pkg.PM_SAT, metric)
    metric = np.where((pick >= 0.4) & (pick < 0.5), metric[:, :1], metric)

    # tones whose every survivor is saturated
    metric[rng.random(tones) < 0.05] = pkg.PM_SAT

    valid = rng.random((tones, K_BEST)) < 0.8
    valid[np.arange(tones), rng.integers(0, K_BEST, size=tones)] = True
    perm = np.argsort(rng.random((tones, N_STREAM)), axis=1)
    modulation = np.array(MODS)[rng.integers(0, len(MODS), size=(tones, N_STREAM))]
    streams = rng.integers(1, N_STREAM + 1, size=tones)
    records = Records.empty(tones)
    records.perm[:] = perm
    bits = search.level_bits(records, modulation, streams)
    paths = np.zeros((tones, K_BEST, pkg.N_LEVEL), dtype=np.int64)
    for level in range(pkg.N_LEVEL):
        pam = 1 << bits[:, level]
        index = (rng.random((tones, K_BEST)) * pam[:, None]).astype(np.int64)
        index = np.where(rng.random((tones, K_BEST)) < 0.3, index[:, :1], index)
        paths[:, :, level] = np.where(bits[:, level : level + 1] > 0, 2 * index - (pam[:, None] - 1), 0)
    tree = search.TreeResult(metric, valid, paths, np.zeros(tones, dtype=bool), np.zeros(tones, dtype=bool))
    mantissa = rng.integers(0, 1 << 16, size=tones)
    exponent = np.where(rng.random(tones) < 0.85, rng.integers(0, 36, size=tones), rng.integers(36, 1 << pkg.LLR_SCALE_EXP_W, size=tones))
    clip = rng.integers(0, 128, size=tones)
    lane_valid = rng.random((tones, N_STREAM)) < 0.9
    ap_llr = rng.integers(-128, 128, size=(tones, N_STREAM, LANE_LLR))
    ap_llr[rng.random(ap_llr.shape) < 0.2] = 0
    ap_llr[rng.random(ap_llr.shape) < 0.05] = -128
    product = np.where(rng.random(tones) < 0.5, rng.integers(0, 1 << 16, size=tones), rng.integers(0, 1 << 31, size=tones))
    if not apriori:
        product[:] = 0
    return tree, perm, bits, mantissa, exponent, clip, lane_valid, ap_llr, product


@test
def llr_vector_matches_per_tone():
    # the vectorized LLR stage against the per-tone one, with unsorted survivors and a priori bytes
    rng = np.random.default_rng(33)
    for apriori in (False, True):
        tones = 1500
        tree, perm, bits, mantissa, exponent, clip, lane_valid, ap_llr, product = random_trees(rng, tones, apriori)
        out = llr.generate(tree, perm, bits, mantissa, exponent, clip, lane_valid, ap_llr, product)
        for t in range(tones):
            survivors = list(zip(tree.valid[t].tolist(), tree.metric[t].tolist(), tree.paths[t].tolist()))
            values, keep, saturated, clipped = llr.llr_tone(
                survivors, bits[t].tolist(), perm[t].tolist(), int(mantissa[t]), int(exponent[t]), int(clip[t]),
                lane_valid[t].tolist(), ap_llr[t].tolist(), int(product[t]),
            )
            assert out.llr[t].tolist() == values and out.keep[t].tolist() == keep, t
            assert (bool(out.saturated[t]), bool(out.clipped[t])) == (saturated, clipped), t
        kept = out.llr[out.keep]
        assert (kept != 0).all() and (np.abs(kept) <= 127).all() and len(kept) > N_STREAM * tones
        assert out.saturated.any() and out.clipped.any() and not out.saturated.all()


@test
def llr_best_and_counter_with_unsorted_survivors():
    # 16-QAM on the real axis of original stream 0: b0 of -3 -1 1 3 is 0 0 1 1, b1 is 0 1 1 0
    level = pkg.N_LEVEL - 2
    def tree_of(metrics, symbols, valid=None):
        count = len(metrics)
        metric = np.zeros((1, K_BEST), dtype=np.int64)
        metric[0, :count] = metrics
        ok = np.zeros((1, K_BEST), dtype=bool)
        ok[0, :count] = True if valid is None else valid
        paths = np.zeros((1, K_BEST, pkg.N_LEVEL), dtype=np.int64)
        paths[0, :count, level] = symbols
        return search.TreeResult(metric, ok, paths, np.zeros(1, dtype=bool), np.zeros(1, dtype=bool))

    bits = np.zeros((1, pkg.N_LEVEL), dtype=np.int64)
    bits[0, level] = 2
    perm = np.arange(N_STREAM)[None, :]
    lanes = np.ones((1, N_STREAM), dtype=bool)
    scale = (np.array([1 << 15]), np.array([0]))

    # best is survivor 1 (least metric, the earlier of two equal ones), counters the least of the other bit value
    tree = tree_of([500, 100, 100, 300], [-3, 1, -1, -1])
    assert llr.best_survivor(tree.metric, tree.valid)[0] == 1
    out = llr.generate(tree, perm, bits, *scale, np.array([9]), lanes)
    assert out.llr[0, 0, 0] == -pkg.rnd(0 * (1 << 15), 20) - 1
    assert out.llr[0, 0, 1] == -pkg.rnd(400 * (1 << 15), 20)

    # an invalid survivor is never best or counter, and a counter at PM_SAT is absent: the clip value
    tree = tree_of([50, 100, pkg.PM_SAT, 400], [1, 1, -1, 3], [False, True, True, True])
    out = llr.generate(tree, perm, bits, *scale, np.array([9]), lanes)
    assert out.llr[0, 0, 0] == -9 and out.clipped[0]
    assert out.llr[0, 0, 1] == -pkg.rnd(300 * (1 << 15), 20)

    # a difference beyond 2^40 is exact: 2^41 * 2^-20 * 2^15 * 2^-16 = 2^20, saturated
    tree = tree_of([7, 7 + (1 << 41)], [1, -1])
    out = llr.generate(tree, perm, bits, np.array([1]), np.array([21]), np.array([9]), lanes)
    assert out.llr[0, 0, 0] == -pkg.rnd(1 << 41, 41) and out.llr[0, 0, 0] == -1
    out = llr.generate(tree, perm, bits, np.array([1 << 15]), np.array([31]), np.array([9]), lanes)
    assert out.llr[0, 0, 0] == -pkg.rnd((1 << 41) * (1 << 15), 51) == -32 and not out.saturated[0]
    out = llr.generate(tree, perm, bits, np.array([1 << 15]), np.array([16]), np.array([9]), lanes)
    assert out.llr[0, 0, 0] == -127 and out.saturated[0]
    huge = llr.magnitude(np.array([(1 << 51) + 3, (1 << 46) + 1, -((1 << 46) + 1)]), np.array([65535]), np.array([35]))
    exact = [min(max(pkg.rnd(v * 65535, 55), 1), 127) for v in ((1 << 51) + 3, (1 << 46) + 1, (1 << 46) + 1)]
    assert huge[0].tolist() == exact and huge[1].tolist() == [pkg.rnd(v * 65535, 55) > 127 for v in ((1 << 51) + 3, (1 << 46) + 1, (1 << 46) + 1)]
    values = [(1 << 51) + 3, 1 << 49, 5, 1 << 60]
    wide = llr.magnitude(np.array(values), np.array([65535, 65535, 65535, 3]), np.array([63, 43, 43, 40]))
    expected = [pkg.rnd(v * m, e + 20) for v, m, e in zip(values, (65535, 65535, 65535, 3), (63, 43, 43, 40))]
    assert wide[0].tolist() == [min(max(v, 1), 127) for v in expected] and wide[1].tolist() == [v > 127 for v in expected]


@test
def llr_with_saturated_best():
    # 16-QAM on sorted column 0 and QPSK on column 1, in the last and first lanes; survivor 1 is invalid at metric 0
    # 16-QAM labels of -3 -1 1 3 are 00 01 11 10, QPSK labels of -1 1 are 0 1
    top = pkg.N_LEVEL - 1
    levels = [top - 1, top, top - 3, top - 2]
    symbols = [
        [[-3, 3, -1, -3], [3, -3, 1, 3], [1, -1, 1, 1], [1, -1, -1, 1]],
        [[1, 3, -3, -1], [-1, -3, 3, 1], [-1, 1, 1, -1], [1, -1, -1, -1]],
    ]
    tones = 4
    near_top = pkg.PM_SAT - 1
    metric = np.array([[pkg.PM_SAT, 0, pkg.PM_SAT, pkg.PM_SAT]] * 2 + [[near_top, 0, pkg.PM_SAT, pkg.PM_SAT]] * 2)
    valid = np.zeros((tones, K_BEST), dtype=bool)
    valid[:, [0, 2, 3]] = True
    paths = np.zeros((tones, K_BEST, pkg.N_LEVEL), dtype=np.int64)
    for t in range(tones):
        for level, row in zip(levels, symbols[t % 2]):
            paths[t, :4, level] = row
    tree = search.TreeResult(np.pad(metric, ((0, 0), (0, K_BEST - 4))), valid, paths, np.zeros(tones, dtype=bool), np.zeros(tones, dtype=bool))
    bits = np.zeros((tones, pkg.N_LEVEL), dtype=np.int64)
    bits[:, levels] = [2, 2, 1, 1]
    perm = np.array([np.roll(np.arange(N_STREAM), 1)] * tones)
    last, first = N_STREAM - 1, 0
    lanes = np.ones((tones, N_STREAM), dtype=bool)
    mantissa, exponent = np.full(tones, 65535), np.zeros(tones, dtype=np.int64)
    clip = np.array([77, 50, 100, 33])

    # best at PM_SAT: magnitude 1 where the other bit value survives, else the clip value, signs from the best
    # best below PM_SAT: every counter-hypothesis is at PM_SAT, so every bit clips
    expected = np.zeros((tones, N_STREAM, LANE_LLR), dtype=np.int64)
    expected[0, last, :4], expected[0, first, :2] = [77, 1, -77, 1], [-77, -1]
    expected[1, last, :4], expected[1, first, :2] = [-1, -1, 1, -1], [1, -1]
    expected[2, last, :4], expected[2, first, :2] = [100, 100, -100, 100], [-100, -100]
    expected[3, last, :4], expected[3, first, :2] = [-33, -33, 33, -33], [33, -33]
    keep = np.zeros(expected.shape, dtype=bool)
    keep[:, last, :4] = keep[:, first, :2] = True

    # strong a priori bytes of both signs must leave every value alone, a subtraction would saturate
    rng = np.random.default_rng(35)
    strong = rng.integers(64, 128, size=(tones, N_STREAM, LANE_LLR)) * rng.choice([-1, 1], size=(tones, N_STREAM, LANE_LLR))
    strong[0, last, 0] = -128
    for ap_llr, product in ((None, np.zeros(tones, dtype=np.int64)), (strong, np.full(tones, (1 << pkg.AP_PRODUCT_W) - 1))):
        out = llr.generate(tree, perm, bits, mantissa, exponent, clip, lanes, ap_llr, product)
        assert out.llr.tolist() == expected.tolist() and out.keep.tolist() == keep.tolist()
        assert out.clipped.tolist() == [True, False, True, True] and not out.saturated.any()
        for t in range(tones):
            survivors = list(zip(valid[t].tolist(), tree.metric[t].tolist(), paths[t].tolist()))
            values, kept, saturated, clipped = llr.llr_tone(
                survivors, bits[t].tolist(), perm[t].tolist(), int(mantissa[t]), int(exponent[t]), int(clip[t]),
                lanes[t].tolist(), None if ap_llr is None else ap_llr[t].tolist(), int(product[t]),
            )
            assert values == expected[t].tolist() and kept == keep[t].tolist(), t
            assert (saturated, clipped) == (False, t != 1), t


def apriori_job(rng, count, modulation, streams, strength=1.0):
    """Tones with received symbols, random a priori bytes (TKEEP applied) and gain_A codes over their range."""
    h = random_channels(rng, count)
    nv = np.exp(rng.uniform(0, np.log(3000), size=count)).astype(np.int64)
    nv[rng.random(count) < 0.1] = 0
    records, _ = qr.qr(h, nv)
    x = scenarios.random_symbols(rng, modulation, N_STREAM, count)
    y = scenarios.received(rng, h, x, 40.0)
    mods = np.full((count, N_STREAM), modulation)
    ap_llr = rng.integers(-128, 128, size=(count, N_STREAM, LANE_LLR))
    ap_llr[rng.random(ap_llr.shape) < 0.15] = 0
    ap_llr[rng.random(count) < 0.1] = 0
    gain_a = (np.exp(rng.uniform(0, np.log(32767), size=count)) * strength).astype(np.int64).clip(0, 32767)
    return detect.ToneJob(records, y, 0, 0, np.arange(count), mods, streams, rng.integers(1, 1 << 16, size=count), rng.integers(0, 128, size=count),
                          rng.random((count, N_STREAM)) < 0.9, None, ap_llr, gain_a)


@test
def apriori_vector_matches_per_tone():
    # the vectorized search and LLRs against the per-tone ones on Python integers, with a priori information,
    # at every constellation and stream count; every third tone also goes through enum_tone and kbest_tone
    rng = np.random.default_rng(34)
    count = 16 if K_BEST > 4 else 60
    reordered = changed = 0
    for modulation in MODS:
        for streams in range(1, N_STREAM + 1):
            job = apriori_job(rng, count, modulation, streams)
            setup = detect.front(job)
            tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"], setup["tables"])
            result = detect.detect(job)
            plain = detect.detect(detect.ToneJob(job.records, job.y, 0, 0, job.tone, job.modulation, job.streams, job.gain, job.clip, job.lane_valid))
            reordered += int(tree.unsorted.sum())
            changed += int((result.llr != plain.llr).any(axis=(1, 2)).sum())
            for t in range(count):
                bits = setup["bits"][t].tolist()
                setups = [search.setup_tone(setup["ap_llr"][t, level].tolist(), int(setup["ap_product"][t]), bits[level]) for level in range(pkg.N_LEVEL)]
                assert [s["weight"] for s in setups] == setup["weight"][t].tolist() and [s["hard"] for s in setups] == setup["hard"][t].tolist()
                survivors = search.search_tone(
                    setup["z"][t].tolist(), setup["r_diag"][t].tolist(), setup["r_off"][t].tolist(),
                    setup["inv_mantissa"][t].tolist(), setup["inv_exponent"][t].tolist(), bits, setups,
                )
                assert tree.valid[t, : len(survivors)].all() and not tree.valid[t, len(survivors) :].any(), (modulation, streams, t)
                for rank, (metric, path) in enumerate(survivors):
                    assert metric == tree.metric[t, rank] and path == tree.paths[t, rank].tolist(), (modulation, streams, t, rank)
                if t % 3 == 0:
                    assert unit_chain(setup, t, setups) == survivors, (modulation, streams, t)
                padded = [(True, m, p) for m, p in survivors] + [(False, 0, [0] * pkg.N_LEVEL)] * (K_BEST - len(survivors))
                values, keep, saturated, clipped = llr.llr_tone(
                    padded, bits, job.records.perm[t].tolist(), int(setup["scale_mantissa"][t]), int(setup["scale_exponent"][t]),
                    int(job.clip[t]), job.lane_valid[t].tolist(), job.ap_llr[t].tolist(), int(setup["ap_product"][t]),
                )
                assert result.llr[t].tolist() == values and result.keep[t].tolist() == keep, (modulation, streams, t)
                assert (bool(result.llr_saturated[t]), bool(result.clipped[t])) == (saturated, clipped)
    print(f"    {reordered} tones with reordered lists, {changed} with changed LLRs")
    total = count * len(MODS) * N_STREAM
    assert reordered > total // 50 and changed > total // 10, (reordered, changed)


def unit_chain(setup, t, setups):
    """One tone through enum_tone and kbest_tone level by level, the merge continuing from child_list_t alone."""
    parents = [(True, 0, [0] * pkg.N_LEVEL)] + [(False, 0, [0] * pkg.N_LEVEL)] * (K_BEST - 1)
    for level in range(pkg.N_LEVEL):
        column = search.level_column(level)
        row = {
            "bits": int(setup["bits"][t, level]),
            "z": int(setup["z"][t, column, level % 2]),
            "r_diag": int(setup["r_diag"][t, column]),
            "r_off": [setup["r_off"][t, offdiag_index(column, j)].tolist() for j in range(column + 1, N_STREAM)],
            "inv_mantissa": int(setup["inv_mantissa"][t, column]),
            "inv_exponent": int(setup["inv_exponent"][t, column]),
            "ap_llr": setup["ap_llr"][t, level].tolist(),
            "ap_product": int(setup["ap_product"][t]),
        }
        enum = search.enum_tone(level, row, parents)
        assert enum["setup"] == setups[level]
        steps = search.kbest_tone(enum["lists"], enum["setup"], enum["r2x8"])
        next_parents = []
        for valid, index, metric, symbol in steps:
            path = list(parents[index][2]) if valid else [0] * pkg.N_LEVEL
            if valid:
                path[level] = symbol
            next_parents.append((valid, metric if valid else 0, path))
        parents = next_parents
    return [(metric, path) for valid, metric, path in parents if valid]


def plain_job(job):
    """The same tones without a priori information."""
    return detect.ToneJob(job.records, job.y, job.phase, job.slope, job.tone, job.modulation, job.streams, job.gain, job.clip, job.lane_valid, job.no_channel)


def with_apriori(job, ap_llr, ap_gain):
    return detect.ToneJob(job.records, job.y, job.phase, job.slope, job.tone, job.modulation, job.streams, job.gain, job.clip, job.lane_valid, job.no_channel, ap_llr, ap_gain)


def same_detection(a, b):
    fields = ("llr", "keep", "overflow", "llr_saturated", "clipped", "unsorted", "best", "best_metric")
    return [name for name in fields if not np.array_equal(getattr(a, name), getattr(b, name))]


@test
def zero_apriori_equals_none():
    # enabled with zero bytes, bytes only where the tone carries no bit, or a zero gain_A: release 1.1's detection
    rng = np.random.default_rng(40)
    count = 150
    for modulation in MODS:
        streams = rng.integers(1, N_STREAM + 1, size=count)
        job = apriori_job(rng, count, modulation, streams)
        reference = detect.detect(plain_job(job))
        carried = detect.used_bytes(job.modulation, job.streams, np.ones((count, N_STREAM), dtype=bool))
        assert not (~carried).all()
        for ap_llr, ap_gain in (
            (np.zeros_like(job.ap_llr), job.ap_gain),
            (np.where(carried, 0, job.ap_llr), np.full(count, (1 << pkg.GAIN_A_W) - 1)),
            (job.ap_llr, 0),
        ):
            assert not same_detection(reference, detect.detect(with_apriori(job, ap_llr, ap_gain))), modulation
        assert same_detection(reference, detect.detect(job)), modulation


@test
def strong_disagreeing_apriori_keeps_the_least_children():
    # BPSK and QPSK with L_A = 127 against every sent bit: at every level the survivors are exactly the K
    # least children of the valid parents, each child metric recomputed from b, R and the penalty
    rng = np.random.default_rng(41)
    count = 300
    for modulation in (hm.MOD_BPSK, hm.MOD_QPSK):
        h = scenarios.rayleigh(rng, 256.0, count)
        x, sent = scenarios.transmit(rng, modulation, N_STREAM, count)
        y = scenarios.received(rng, h, x, 24.0)
        records, _ = qr.qr(h, np.full(count, 36))
        ap_llr = np.where(sent == 1, 127, -127)
        job = detect.ToneJob(records, y, 0, 0, np.arange(count), modulation, N_STREAM, 0x100, 127, np.ones((count, N_STREAM), dtype=bool), None, ap_llr, 1 << pkg.GAIN_A_FRAC)
        setup = detect.front(job)
        tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"], setup["tables"], keep_levels=True)
        metric = np.zeros((count, K_BEST), dtype=np.int64)
        disagreeing_nearest = 0
        for level, data in enumerate(tree.levels):
            column = search.level_column(level)
            bits = setup["bits"][:, level]
            r_diag = setup["r_diag"][:, column][:, None, None]
            symbols = np.where(bits[:, None, None] > 0, np.array([-1, 1])[None, None, :], 0)
            distance = (data["b"][:, :, None] - r_diag * symbols) ** 2
            assert (np.abs(data["b"][:, :, None] - r_diag * symbols) < 1 << 20).all()
            penalty = search.penalty(symbols, setup["tables"][:, level], bits[:, None, None])
            children = metric[:, :, None] + distance + penalty
            single = np.arange(2)[None, None, :] >= np.where(bits > 0, 2, 1)[:, None, None]
            children = np.where(data["parent_valid"][:, :, None] & ~single, children, pkg.PM_SAT + 1)
            least = np.sort(children.reshape(count, -1), axis=1)[:, :K_BEST]
            least_valid = least <= pkg.PM_SAT
            assert np.array_equal(data["valid"], least_valid), level
            assert np.array_equal(np.where(least_valid, least, 0), np.where(data["valid"], data["metric"], 0)), level
            nearest_penalty = np.where(data["lists"]["symbol"] > 0, penalty[:, :, 1], penalty[:, :, 0])
            disagreeing_nearest += int(((nearest_penalty > 0) & data["parent_valid"] & (bits[:, None] > 0)).sum())
            metric = np.where(data["valid"], data["metric"], 0)
        assert not tree.unsorted.any()
        assert disagreeing_nearest > count * N_STREAM, disagreeing_nearest


def single_stream_tones(rng, count, modulation, nv, noise, gain=0x100, channel=256.0):
    h = scenarios.rayleigh(rng, channel, count)
    x, sent = scenarios.transmit(rng, modulation, 1, count)
    y = scenarios.received(rng, h, x, noise)
    records, _ = qr.qr(h, np.full(count, nv))
    job = detect.ToneJob(records, y, 0, 0, np.arange(count), modulation, 1, gain, 127, np.ones((count, N_STREAM), dtype=bool))
    return job, sent


@test
def full_strength_apriori_in_and_above_the_range():
    rng = np.random.default_rng(42)
    largest_gain = (1 << pkg.GAIN_A_W) - 1

    # one stream: the extrinsic output is exactly the LLR without a priori information, whatever L_A is
    for modulation in (hm.MOD_BPSK, hm.MOD_QPSK):
        for nv in (16384, 0xFFFF):
            job, sent = single_stream_tones(rng, 200, modulation, nv, 512.0)
            reference = detect.detect(plain_job(job))
            for ap_gain in (1 << pkg.GAIN_A_FRAC, largest_gain):
                for ap_llr in (np.full_like(sent, 127), np.full_like(sent, -128), np.where(rng.random(sent.shape) < 0.5, 127, -127)):
                    result = detect.detect(with_apriori(job, ap_llr, ap_gain))
                    assert same_detection(reference, result) == ["best", "best_metric"] or same_detection(reference, result) == ["best_metric"]
                    assert (result.best_metric >= reference.best_metric).all() and (result.best_metric < pkg.PM_SAT).all()
                    assert not result.clipped.any() and (np.abs(reference.llr[reference.keep]) < 127).mean() > 0.9

    # every stream at the largest constellation, L_A = 127 against every sent bit: at nv 16384 every survivor metric
    # is the exact sum of Euclidean terms and penalties, above the range each is exact or PM_SAT
    largest = max(code for code in MODS if code <= hm.MOD_QAM4K)
    count = 60
    saturated = 0
    for nv in (16384, 0xFFFF):
        h = scenarios.rayleigh(rng, 256.0, count)
        x, sent = scenarios.transmit(rng, largest, N_STREAM, count)
        y = scenarios.received(rng, h, x, 4.0 * np.sqrt(nv))
        records, _ = qr.qr(h, np.full(count, nv))
        ap_llr = np.where(sent == 1, 127, -127)
        job = detect.ToneJob(records, y, 0, 0, np.arange(count), largest, N_STREAM, 0x100, 127, np.ones((count, N_STREAM), dtype=bool), None, ap_llr, largest_gain)
        setup = detect.front(job)
        tree = search.run_tree(setup["z"], setup["r_diag"], setup["r_off"], setup["inv_mantissa"], setup["inv_exponent"], setup["bits"], setup["tables"])
        result = detect.detect(job)
        for t in range(count):
            bits = setup["bits"][t].tolist()
            setups = [search.setup_tone(setup["ap_llr"][t, level].tolist(), int(setup["ap_product"][t]), bits[level]) for level in range(pkg.N_LEVEL)]
            survivors = []
            for rank in range(K_BEST):
                path = tree.paths[t, rank].tolist()
                exact = 0
                for level in range(pkg.N_LEVEL):
                    column = search.level_column(level)
                    row_off = [setup["r_off"][t, offdiag_index(column, j)].tolist() for j in range(column + 1, N_STREAM)]
                    b, _ = search.residual_tone(level, int(setup["z"][t, column, level % 2]), row_off, path)
                    error = b - int(setup["r_diag"][t, column]) * path[level]
                    assert abs(error) < 1 << 20
                    exact += error * error + search.penalty_tone(path[level], setups[level])
                got = int(tree.metric[t, rank])
                if nv <= 16384:
                    assert got == exact < pkg.PM_SAT - (1 << 48), (t, rank)
                else:
                    assert got in (exact, pkg.PM_SAT), (t, rank)
                    saturated += got == pkg.PM_SAT
                survivors.append((bool(tree.valid[t, rank]), got, path))
            assert all(valid for valid, _, _ in survivors)
            values, keep, _, clipped = llr.llr_tone(
                survivors, bits, records.perm[t].tolist(), int(setup["scale_mantissa"][t]), int(setup["scale_exponent"][t]), 127,
                [True] * N_STREAM, ap_llr[t].tolist(), int(setup["ap_product"][t]),
            )
            assert result.llr[t].tolist() == values and bool(result.clipped[t]) == clipped
    print(f"    {saturated} survivors at PM_SAT above the range")
    # 48 bits against the a priori information reach PM_SAT, the 16 of the reduced build's 16-QAM only just
    assert saturated > 0 or pkg.BITS_AXIS_MAX < 6


@test
def saturating_aposteriori_and_damped_gain():
    # channel evidence of 20 to 110 with L_A = +-127 at gain_A = 1 / LLR gain: the a posteriori value passes 127,
    # and the output is the channel's own LLR, not the clamped difference
    rng = np.random.default_rng(43)
    gain = 0x400
    inverse = (1 << pkg.GAIN_A_FRAC) * 256 // gain
    noise = 160.0 * np.sqrt(N_RX / 4)
    for modulation in (hm.MOD_BPSK, hm.MOD_QPSK):
        job, sent = single_stream_tones(rng, 600, modulation, int(round(noise**2 / 16)), noise, gain)
        reference = detect.detect(plain_job(job))
        for ap_gain in (inverse, inverse // 2):
            for sign in (1, -1):
                ap_llr = np.full_like(sent, 127 * sign)
                result = detect.detect(with_apriori(job, ap_llr, ap_gain))
                assert np.array_equal(result.llr, reference.llr) and np.array_equal(result.llr_saturated, reference.llr_saturated)
                agreeing = reference.keep & (np.sign(reference.llr) == sign) & (np.abs(reference.llr) >= 20) & (np.abs(reference.llr) < 127)
                assert agreeing.sum() > 50, agreeing.sum()

    # no channel evidence (y = 0), L_A = +-100 at a damped and a full gain_A: the extrinsic value is 0, output as +-1
    job, _ = single_stream_tones(rng, 50, hm.MOD_BPSK, 400, 0.0, gain)
    job.y = np.zeros_like(job.y)
    for ap_gain in (inverse // 2, inverse):
        for sign in (1, -1):
            ap_llr = np.zeros((50, N_STREAM, LANE_LLR), dtype=np.int64)
            ap_llr[:, 0, 0] = 100 * sign
            result = detect.detect(with_apriori(job, ap_llr, ap_gain))
            assert (result.llr[:, 0, 0] == sign).all() and not result.llr[:, 0, 1:].any()
            # the best path takes the symbol L_A favours, with the penalty |L_A| gain_A sigma^2 on the other one
            rows = np.arange(50)
            level = 2 * (N_STREAM - 1 - np.argmax(job.records.perm == 0, axis=1))
            assert (result.best[rows, level] == -sign).all()
            setup = detect.front(with_apriori(job, ap_llr, ap_gain))
            assert (setup["weight"][rows, level, 0] == 100 * ap_gain * job.records.noise_var * 256).all()
            assert (setup["weight"][rows, level, 0] == 100 * ap_gain / 4096 * 16 * job.records.noise_var * 65536).all()


@test
def gray_labels():
    assert list(llr.label(np.array([-3, -1, 1, 3]), 2)) == [0, 1, 3, 2]
    assert list(llr.label(np.array([-1, 1]), 1)) == [0, 1]
    assert list(llr.label(np.array([-7, -5, -3, -1, 1, 3, 5, 7]), 3)) == [0, 1, 3, 2, 6, 7, 5, 4]
    assert llr.label(np.array([63]), 6)[0] == 32 and llr.label(np.array([-63]), 6)[0] == 0
    assert list(llr.label_bit(np.array([-3, -1, 1, 3]), 2, 0)) == [0, 0, 1, 1]


@test
def noise_free_decoding_every_constellation():
    rng = np.random.default_rng(12)
    count = 1024
    for modulation in MODS:
        h = clean_channel(rng, count)
        points, labels = float_ref.stream_points(modulation)
        index = rng.integers(0, len(points), size=(count, N_STREAM))
        y = scenarios.received(rng, h, points[index])
        records, _ = qr.qr(h, np.ones(count, dtype=np.int64))
        result = detect.detect(symbol_job(records, y, modulation))
        width = labels.shape[1]
        decided = (result.llr[:, :, :width] < 0).astype(int)
        assert np.array_equal(decided, labels[index]), (modulation, int((decided != labels[index]).sum()))
        assert not result.unsorted.any()


@test
def model_agrees_with_float_kbest():
    rng = np.random.default_rng(13)
    count = 3000
    for modulation, noise in [(code, noise) for code, noise in ((1, 60.0), (2, 25.0), (3, 10.0)) if code in MODS]:
        h = scenarios.rayleigh(rng, 256.0, count)
        points, labels = float_ref.stream_points(modulation)
        index = rng.integers(0, len(points), size=(count, N_STREAM))
        y = scenarios.received(rng, h, points[index], noise)
        nv = np.full(count, max(int(round(noise**2 / 16)), 1))
        records, _ = qr.qr(h, nv)
        result = detect.detect(symbol_job(records, y, modulation))
        reference, used, _ = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, modulation, perm=records.perm)
        width = labels.shape[1]
        agree = (np.sign(result.llr[:, :, :width]) == np.sign(reference[:, :, :width])).mean()
        assert agree > 0.998, (modulation, agree)
        finite = np.isfinite(reference[:, :, :width]) & (np.abs(result.llr[:, :, :width]) < 127)
        scaled = result.llr[:, :, :width][finite]
        expected = reference[:, :, :width][finite]
        assert np.median(np.abs(scaled - expected)) <= 1.0, (modulation, np.median(np.abs(scaled - expected)))


@test
def exhaustive_reference_matches_brute_force():
    rng = np.random.default_rng(14)
    for modulation, streams in ((0, 4), (1, 4), (2, 3), (2, 4), (3, 2), (1, 1)):
        count = 60
        rows = max(N_RX, 4)
        h = (rng.standard_normal((count, rows, 4)) + 1j * rng.standard_normal((count, rows, 4))) * 200
        points, labels = float_ref.stream_points(modulation)
        x = points[rng.integers(0, len(points), size=(count, streams))]
        y = np.einsum("trc,tc->tr", h[:, :, :streams], x) + (rng.standard_normal((count, rows)) + 1j * rng.standard_normal((count, rows))) * 50
        nv = np.full(count, 150)
        fast = float_ref.exhaustive_maxlog(h, y, nv, modulation, streams)
        direct = float_ref.exhaustive_direct(h, y, nv, modulation, streams)
        assert np.abs(fast - direct).max() < 1e-6 * max(1.0, np.abs(direct).max())

        # with a priori LLRs, -128 read as -127, the extrinsic values of both
        part = slice(0, 20)
        ap_bytes = rng.integers(-128, 128, size=(20, 4, 12))
        ap = float_ref.apriori_natural(ap_bytes, rng.integers(0, 1 << pkg.GAIN_A_W, size=20))
        fast = float_ref.exhaustive_maxlog(h[part], y[part], nv[part], modulation, streams, ap=ap)
        direct = float_ref.exhaustive_direct(h[part], y[part], nv[part], modulation, streams, ap=ap)
        assert np.abs(fast - direct).max() < 1e-6 * max(1.0, np.abs(direct).max())
        assert float_ref.apriori_natural(np.array([[-128, 5]]), np.array([2048]))[0].tolist() == [-63.5, 2.5]
        if streams == 1:
            without = float_ref.exhaustive_maxlog(h[part], y[part], nv[part], modulation, streams)
            assert np.abs(fast - without).max() < 1e-6 * max(1.0, np.abs(direct).max())


@test
def float_references_with_apriori():
    rng = np.random.default_rng(15)
    count = 800 if K_BEST > 4 else 2000

    # zero a priori information changes nothing, and one stream's extrinsic values do not depend on L_A
    h = scenarios.rayleigh(rng, 256.0, 200)
    x, _ = scenarios.transmit(rng, hm.MOD_QPSK, 1, 200)
    y = scenarios.received(rng, h, x, 100.0)
    nv = np.full(200, 600)
    plain = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, hm.MOD_QPSK, 1)
    zero = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, hm.MOD_QPSK, 1, ap=np.zeros((200, 4, 12)))
    assert all(np.array_equal(a, b) for a, b in zip(plain, zero))
    strong = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, hm.MOD_QPSK, 1, ap=rng.uniform(-600, 600, size=(200, 4, 12)))
    assert np.abs(strong[0][plain[1]] - plain[0][plain[1]]).max() < 1e-6

    # the model against float K-best with the same a priori information, informative and sometimes wrong
    for modulation, noise in [(code, noise) for code, noise in ((1, 70.0), (2, 30.0), (3, 14.0)) if code in MODS]:
        h = scenarios.rayleigh(rng, 256.0, count)
        x, sent = scenarios.transmit(rng, modulation, N_STREAM, count)
        y = scenarios.received(rng, h, x, noise)
        nv = np.full(count, max(int(round(noise**2 / 16)), 1))
        records, _ = qr.qr(h, nv)
        magnitude = rng.integers(0, 12, size=sent.shape)
        ap_bytes = np.where(sent == 0, magnitude, -magnitude) * np.where(rng.random(sent.shape) < 0.8, 1, -1)
        ap_gain = np.full(count, 1 << pkg.GAIN_A_FRAC)
        job = detect.ToneJob(records, y, 0, 0, np.arange(count), modulation, N_STREAM, 0x100, 127, np.ones((count, N_STREAM), dtype=bool), None, ap_bytes, ap_gain)
        result = detect.detect(job)
        ap = float_ref.apriori_natural(ap_bytes, ap_gain)
        reference, used, _ = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, modulation, perm=records.perm, ap=ap)
        plain, _, _ = float_ref.kbest(scenarios.complex_of(h), scenarios.complex_of(y), nv, modulation, perm=records.perm)
        width = 2 * pkg.bits_per_axis(modulation, False)
        model, expected = result.llr[:, :, :width], reference[:, :, :width]
        agree = (np.sign(model) == np.sign(expected)).mean()
        assert agree > 0.995, (modulation, agree)
        finite = np.isfinite(expected) & (np.abs(model) < 127)
        assert np.median(np.abs(model[finite] - expected[finite])) <= 1.0, (modulation, np.median(np.abs(model[finite] - expected[finite])))
        both = used & np.isfinite(plain) & np.isfinite(reference)
        assert (np.abs(reference[both] - plain[both]) > 1.0).mean() > 0.05


@test
def accuracy_trial_at_the_build():
    # the accuracy run's channel size follows the build, and its three detectors agree at high SNR
    if pkg.REDUCED_BUILD:
        return
    trial = accuracy.Trial(hm.MOD_QAM16, 200, 5)
    assert trial.h.shape == (200, N_RX, 4, 2) and trial.noise.shape == (200, N_RX)
    snr = accuracy.SEARCH_RANGES[N_RX]["qam16"][1]
    for detector in (accuracy.model_soft, accuracy.exhaustive_soft, accuracy.kbest_soft):
        assert accuracy.ber(trial, snr, detector) < 1e-3, (detector.__name__, snr)
    low = accuracy.SEARCH_RANGES[N_RX]["qam16"][0]
    assert accuracy.ber(trial, low, accuracy.exhaustive_soft) > 1e-3

    # with a priori bytes at the consistent gains, near the mutual information asked for
    trial = accuracy.Trial(hm.MOD_QAM16, 400, 6, apriori=True)
    assert abs(trial.byte_information() - accuracy.MUTUAL_INFORMATION) < 0.02, trial.byte_information()
    assert trial.ap_gain * trial.gain == 1 << (pkg.GAIN_A_FRAC + 8)
    assert ((trial.apriori_bytes() > 0) == (trial.bits == 0)).mean() > 0.75 and (trial.ap_bytes[:, :, trial.width:] == 0).all()
    snr = accuracy.SEARCH_RANGES[N_RX]["ap_qam16"][1]
    for detector in (accuracy.model_soft, accuracy.exhaustive_soft, accuracy.kbest_soft):
        assert accuracy.ber(trial, snr, detector) < 1e-3, (detector.__name__, snr)
    low = accuracy.SEARCH_RANGES[N_RX]["ap_qam16"][0]
    assert accuracy.ber(trial, low, accuracy.kbest_soft) > 1e-3


@test
def consistent_gaussian_apriori():
    # the quadrature of the mutual information against a Monte Carlo estimate, and the mean at 0.5 per bit
    rng = np.random.default_rng(17)
    for mean in (0.5, 2.0, 6.0):
        llr = mean + np.sqrt(2 * mean) * rng.standard_normal(400000)
        estimate = 1 - np.logaddexp(0, -llr).mean() / np.log(2)
        assert abs(accuracy.apriori_information(mean) - estimate) < 0.005, (mean, estimate)
    mean = accuracy.consistent_mean(0.5)
    assert abs(accuracy.apriori_information(mean) - 0.5) < 1e-9 and 2.0 < mean < 2.2, mean


@test
def exhaustive_decisions_match_brute_force():
    # the least-metric bits against the signs of brute-force max-log a posteriori LLRs
    rng = np.random.default_rng(16)
    for modulation, streams, count, noise in ((0, 4, 100, 300.0), (1, 4, 200, 200.0), (2, 4, 150, 100.0), (2, 3, 100, 80.0), (3, 2, 150, 40.0)):
        rows = max(N_RX, 4)
        h = (rng.standard_normal((count, rows, 4)) + 1j * rng.standard_normal((count, rows, 4))) * 200
        points, labels = float_ref.stream_points(modulation)
        x = points[rng.integers(0, len(points), size=(count, streams))]
        noise *= np.sqrt(rows / 4)
        y = np.einsum("trc,tc->tr", h[:, :, :streams], x) + (rng.standard_normal((count, rows)) + 1j * rng.standard_normal((count, rows))) * noise
        nv = np.full(count, int(noise**2 / 16))
        for ap in (None, float_ref.apriori_natural(rng.integers(-128, 128, size=(count, 4, 12)), rng.integers(0, 1 << 13, size=count))):
            width = labels.shape[1]
            post = float_ref.exhaustive_maxlog(h, y, nv, modulation, streams, ap=ap) + (0 if ap is None else ap[:, :streams, :width])
            decided = float_ref.exhaustive_decisions(h, y, nv, modulation, streams, ap=ap, chunk=64)
            assert decided.shape == post.shape and np.array_equal(decided, (post < 0).astype(np.int64)), (modulation, streams)
            errors = (decided != labels[np.argmin(np.abs(x[:, :, None] - points[None, None, :]), axis=2)]).mean()
            assert 0.005 < errors < (0.3 if ap is None else 1.0), (modulation, streams, errors)


# block
def small_table(block, entries, shadow=True):
    for n, value in enumerate(entries):
        assert not block.write(hm.A_RU_WINDOW + 8 * n, value & 0xFFFFFFFF)
        assert not block.write(hm.A_RU_WINDOW + 8 * n + 4, value >> 32)


def channel_for(rng, nv=4):
    return hm.ChannelBeats.channel_set(scenarios.rayleigh(rng, 300.0), nv)


def short_symbol(rng, count, **flags):
    beats = hm.DataBeats.symbol(rng.integers(-300, 300, size=(count, N_RX, 2)), **flags)
    return beats


@test
def entries_beyond_the_build_saturate():
    # the window keeps the shipped layout, and the table holds what the build can use
    block = hm.Block()
    entry = hm.ru_entry(0x1A5, True, True, 4, (0x11, 0x22, 0x33, 0x44), (hm.MOD_QAM64, hm.MOD_RSVD, 5, 1))
    entry |= 0x9 << 60
    small_table(block, [entry])
    low, high = block.read(hm.A_RU_WINDOW)[0], block.read(hm.A_RU_WINDOW + 4)[0]
    if pkg.REDUCED_BUILD:
        assert (low, high) == (0x221170A5, 0x90120000), (hex(low), hex(high))
    else:
        assert (low, high) == (entry & 0xFFFFFFFF, entry >> 32), (hex(low), hex(high))
    for streams in range(1, 5):
        for code in range(8):
            value = hm.ru_held(hm.ru_entry(0, True, True, streams, (1, 2, 3, 4), (code,) * 4))
            fields = hm.ru_fields(value)
            assert fields["streams"] == min(streams, N_STREAM)
            assert fields["modulation"] == [min(code, MODS[-1])] * N_STREAM
            assert fields["users"] == [1, 2, 3, 4][:N_STREAM]

    # detection takes the held fields: two lanes of the largest constellation at the reduced build
    rng = np.random.default_rng(26)
    block.write(hm.A_CTRL, 1)
    block.channel(channel_for(rng))
    out = block.data(short_symbol(rng, 4, mark=True, ppdu=True))
    bytes_used = [2 * pkg.bits_per_axis(code, False) for code in hm.ru_fields(hm.ru_held(entry))["modulation"]]
    assert (out.keep.sum(axis=2) == bytes_used).all(), out.keep.sum(axis=2)
    assert out.users[0].tolist() == [0x11, 0x22, 0x33, 0x44][:N_STREAM]


@test
def registers_and_errors():
    block = hm.Block()
    assert block.read(hm.A_ID) == (0x48534401, False)
    assert block.read(hm.A_LATENCY) == (pkg.LATENCY | pkg.CHAINS_CODE << 16, False)
    assert (pkg.LATENCY == 361 or pkg.REDUCED_BUILD) and pkg.CHAINS_CODE == {2: 2, 4: 0, 8: 1}[N_RX]
    assert block.read(hm.A_GAIN) == (0x400, False) and block.read(hm.A_CLIP) == (0x7F, False)
    assert block.read(hm.A_STATUS) == (1 << hm.STATUS_FLUSHING, False)
    for address in (0x018, 0x01C, 0x030, 0x128, 0x168, 0x7FC):
        assert block.read(address) == (0, True) and block.write(address, 1)
    assert not block.write(hm.A_GAIN, 0xFFFF1234, 0x1) and block.read(hm.A_GAIN)[0] == 0x434
    assert block.write(hm.A_RU_WINDOW, 5, 0x7)

    # APRIORI holds bit 0 and bits 11:8 and 30:16, counter 9 and its last-PPDU copy are read-only
    assert block.read(0x02C) == (0, False) and block.read(0x124) == (0, False) and block.read(0x164) == (0, False)
    assert not block.write(0x124, 5) and not block.write(0x164, 5) and block.read(0x124) == (0, False)
    assert not block.write(0x02C, 0xFFFFFFFF) and block.read(0x02C) == (0x7FFF0F01, False)
    assert not block.write(0x02C, 0x12345678, 0x4) and block.read(0x02C) == (0x7F340F01, False)

    assert not block.write(hm.A_CTRL, 1) and block.read(hm.A_CTRL)[0] == 1 and block.read(hm.A_STATUS)[0] == 0xC00, "a COMMIT write does not arm the port"
    assert block.write(hm.A_GAIN, 1) and block.write(hm.A_RU_WINDOW, 1) and block.read(hm.A_GAIN)[0] == 0x434
    assert block.write(0x02C, 0) and block.read(0x02C)[0] == 0x7F340F01
    assert block.write(hm.A_CTRL, 1) and block.write(hm.A_CTRL, 0xFFFFFFFF, 0x1)
    assert not block.write(hm.A_CTRL, 0) and not block.write(hm.A_CTRL, 1, 0xE) and block.commit_pending

    # AP_ARM with COMMIT while a commit is pending is refused whole, and alone it is taken and reads 0
    assert block.write(hm.A_CTRL, 3) and block.flushing
    assert not block.write(hm.A_CTRL, 2, 0xE) and block.flushing
    assert not block.write(hm.A_CTRL, 2) and not block.flushing and block.read(hm.A_CTRL)[0] == 1
    assert block.read(hm.A_STATUS)[0] == 0x400 and not block.write(hm.A_CTRL, 2) and not block.flushing
    block.irq_status = 0b10101
    assert not block.irq
    block.write(hm.A_IRQ_ENABLE, 0x4)
    assert not block.irq
    block.write(hm.A_IRQ_ENABLE, 0x10)
    assert block.irq
    block.write(hm.A_IRQ_STATUS, 0x10)
    assert block.irq_status == 0b00101 and not block.irq


@test
def banks_swaps_and_missing_channel():
    rng = np.random.default_rng(15)
    block = hm.Block()
    small_table(block, [hm.ru_entry(0, True, True, 1, (3, 0, 0, 0), (1, 0, 0, 0))])
    block.write(hm.A_CTRL, 1)
    out = block.data(short_symbol(rng, 10, mark=True, ppdu=True))
    assert out.no_channel.all() and (out.llr == 0).all()
    assert np.array_equal(out.keep[:, 0, :2], np.ones((10, 2), dtype=bool)) and not out.keep[:, 1:].any()
    assert block.counters[hm.C_MISSING] == 10 and block.irq_status & 2
    block.channel(channel_for(rng))
    assert block.status() == 0xA20
    block.channel(channel_for(rng))
    assert block.counters[hm.C_SETS] == 2 and block.status() == 0xA20
    out = block.data(short_symbol(rng, 10, mark=True))
    assert not out.no_channel.any() and block.status() == 0xB30 and block.counters[hm.C_SWAPS] == 1
    assert out.symbol.tolist() == [1] * 10
    out = block.data(short_symbol(rng, 10, mark=True))
    assert block.active_bank == 1 and block.counters[hm.C_MISSING] == 11 and not out.no_channel.any()

    framing = block.counters[hm.C_FRAMING]
    block.channel(hm.ChannelBeats.channel_set(scenarios.rayleigh(rng, 300.0)[: N_TONE - 1], 1))
    assert block.banks[0].state == hm.INVALID and block.counters[hm.C_FRAMING] == framing + 1
    h = scenarios.rayleigh(rng, 300.0)
    beats = hm.ChannelBeats(np.concatenate([h[:50], h]), 4, False, False)
    beats.first[[10, 50]] = True
    beats.last[-1] = True
    block.channel(beats)
    assert block.banks[0].state == hm.READY and block.counters[hm.C_FRAMING] == framing + 2
    beats = hm.ChannelBeats.channel_set(h, 4)
    beats.last[-1] = False
    block.channel(beats)
    assert block.banks[0].state == hm.INVALID and block.counters[hm.C_FRAMING] == framing + 3
    assert block.counters[hm.C_SETS] == 3


@test
def one_event_per_beat():
    rng = np.random.default_rng(23)
    block = hm.Block()

    # a marked start beat with nothing to swap in, itself detected without a bank and cut by tlast
    block.data(short_symbol(rng, 1, mark=True, ppdu=True))
    assert block.counters[hm.C_MISSING] == 1 and block.counters[hm.C_FRAMING] == 1
    assert block.irq_status == (1 << hm.IRQ_MISSING) | (1 << hm.IRQ_FRAMING)
    block.data(short_symbol(rng, 5, mark=True))
    assert block.counters[hm.C_MISSING] == 6 and block.counters[hm.C_FRAMING] == 2

    # a start inside a symbol that also carries an early tlast
    open_symbol = short_symbol(rng, 4)
    open_symbol.last[-1] = False
    block.data(open_symbol)
    assert block.counters[hm.C_FRAMING] == 2
    out = block.data(short_symbol(rng, 1))
    assert block.counters[hm.C_FRAMING] == 3 and out.last.tolist() == [True]
    assert block.events[-2:] == [("framing", "start inside a symbol"), ("framing", "early tlast")]

    # a first beat with tlast inside a set ends both sets
    h = scenarios.rayleigh(rng, 300.0)
    beats = hm.ChannelBeats(h[:20], 4, False, False)
    beats.first[[0, 12]] = True
    beats.last[12] = True
    block.channel(beats)
    assert block.counters[hm.C_FRAMING] == 4 and block.banks[1].state == hm.INVALID
    assert block.events[-2:] == [("channel_discard", 1), ("channel_discard", 1)]
    assert block.counters[hm.C_SETS] == 0 and block.counters[hm.C_MISSING] == 11


@test
def symbol_count_and_tags_after_reset():
    rng = np.random.default_rng(21)
    block = hm.Block()
    small_table(block, [hm.ru_entry(0, True, True, 2, (7, 8, 0, 0), (1, 1, 0, 0))])
    block.channel(channel_for(rng))
    assert block.status() == 0x820

    # no commit yet: the active copy is invalid, so the entry fields are 0 and exact
    out = block.data(short_symbol(rng, 6, mark=True))
    assert out.symbol.tolist() == [0] * 6 and out.ru_index.tolist() == [0] * 6
    assert (out.users == 0).all() and not out.lane_valid.any() and not out.keep.any()
    assert all(mask == hm.TUSER_ALL for mask in out.tuser_mask)
    assert block.status() == 0x930 and not out.no_channel.any()
    out = block.data(short_symbol(rng, 3))
    assert out.symbol.tolist() == [1] * 3

    block.write(hm.A_CTRL, 1)
    out = block.data(short_symbol(rng, 3, mark=True, ppdu=True))
    assert out.symbol.tolist() == [0] * 3 and out.users[0].tolist() == [7, 8, 0, 0][:N_STREAM]
    assert block.banks[0].state == hm.INVALID and block.counters[hm.C_MISSING] == 1
    block.reset()
    out = block.data(short_symbol(rng, 2))
    assert out.symbol.tolist() == [0, 0] and out.no_channel.all()


@test
def qr_saturation_counts():
    rng = np.random.default_rng(22)
    block = hm.Block()
    real_qr = hm.qr_unit.qr

    def forced(h, nv):
        records, overflow = real_qr(h, nv)
        overflow[[3, 9, N_TONE - 96]] = True
        return records, overflow

    hm.qr_unit.qr = forced
    try:
        block.channel(channel_for(rng))
    finally:
        hm.qr_unit.qr = real_qr
    assert block.counters[hm.C_SATURATIONS] == 3 and block.irq_status == 1 << hm.IRQ_SATURATION


@test
def data_framing_cases():
    rng = np.random.default_rng(16)
    block = hm.Block()
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    block.write(hm.A_CTRL, 1)
    block.channel(channel_for(rng))
    stray = hm.DataBeats(rng.integers(-9, 9, size=(3, N_RX, 2)), False, False, False, False, 0, 0, [False, True, False])
    assert len(block.data(stray)) == 0 and block.irq_status == 0
    first = short_symbol(rng, 20, mark=True, ppdu=True)
    first.last[-1] = False
    out = block.data(first)
    assert len(out) == 20 and not out.last.any() and out.ppdu.tolist() == [True] + [False] * 19
    out = block.data(short_symbol(rng, 5))
    assert block.counters[hm.C_FRAMING] == 2 and out.last.tolist() == [False] * 4 + [True]
    assert out.tone.tolist() == list(range(5)) and out.symbol.tolist() == [1] * 5
    full = hm.DataBeats.symbol(rng.integers(-300, 300, size=(N_TONE + 2, N_RX, 2)))
    full.last[:] = False
    out = block.data(full)
    assert len(out) == pkg.N_TONE and out.last[-1] and block.counters[hm.C_FRAMING] == 3
    ordinary = short_symbol(rng, 3, ppdu=True)
    block.data(ordinary)
    assert block.counters[hm.C_SYMBOLS] == 4 and block.symbol_count == 3


@test
def ppdu_restart_and_commit():
    rng = np.random.default_rng(17)
    block = hm.Block()
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    block.write(hm.A_CTRL, 1)
    block.channel(channel_for(rng))
    block.data(short_symbol(rng, 8, mark=True, ppdu=True))
    block.data(short_symbol(rng, 8))
    block.write(hm.A_GAIN, 0x80)
    assert block.active["gain"] == 0x400
    small_table(block, [hm.ru_entry(0, True, True, 2, (5, 6, 0, 0), (2, 2, 0, 0))])
    block.write(hm.A_CTRL, 1)
    block.data(short_symbol(rng, 8, mark=True))
    assert block.commit_pending and block.active["gain"] == 0x400
    out = block.data(short_symbol(rng, 8, mark=True, ppdu=True))
    assert not block.commit_pending and block.active["gain"] == 0x80
    assert out.users[0].tolist() == [5, 6, 0, 0][:N_STREAM]
    assert out.lane_valid[0].tolist() == [True, True, False, False][:N_STREAM]
    assert block.last_counters[hm.C_SYMBOLS] == 3 and block.counters[hm.C_SYMBOLS] == 1
    assert block.last_counters[hm.C_TONES] == 24 and block.counters[hm.C_TONES] == 8
    assert block.last_counters[hm.C_MISSING] == 1 and block.counters[hm.C_MISSING] == 1
    assert out.symbol.tolist() == [0] * 8


@test
def ru_walk():
    rng = np.random.default_rng(18)
    block = hm.Block()
    if N_STREAM == 4:
        table = [
            hm.ru_entry(0, True, False, 1, (1, 0, 0, 0), (1, 0, 0, 0)),
            hm.ru_entry(2, True, False, 4, (2, 3, 4, 5), (2, 2, 2, 2)),
            hm.ru_entry(3, False, False, 4, (6, 7, 8, 9), (1, 1, 1, 1)),
            hm.ru_entry(3, True, False, 2, (10, 11, 0, 0), (0, 3, 0, 0)),
            hm.ru_entry(9, True, True, 3, (12, 13, 14, 0), (6, 5, 4, 0)),
            hm.ru_entry(0, True, False, 1, (99, 0, 0, 0), (1, 0, 0, 0)),
        ]
        kept = {0: [2, 0, 0, 0], 2: [4, 4, 4, 4], 3: [0, 0, 0, 0], 4: [1, 6, 0, 0], 9: [12, 10, 8, 0]}
    else:
        table = [
            hm.ru_entry(0, True, False, 1, (1, 0), (1, 0)),
            hm.ru_entry(2, True, False, 2, (2, 3), (2, 2)),
            hm.ru_entry(3, False, False, 2, (6, 7), (1, 1)),
            hm.ru_entry(3, True, False, 2, (10, 11), (0, 2)),
            hm.ru_entry(9, True, True, 2, (12, 13), (2, 1)),
            hm.ru_entry(0, True, False, 1, (99, 0), (1, 0)),
        ]
        kept = {0: [2, 0], 2: [4, 4], 3: [0, 0], 4: [1, 4], 9: [4, 2]}
    small_table(block, table)
    block.write(hm.A_CTRL, 1)
    block.channel(channel_for(rng))
    out = block.data(short_symbol(rng, 20, mark=True, ppdu=True))
    assert out.ru_index.tolist() == [0, 0, 1, 2, 3, 3, 3, 3, 3, 4] + [4] * 10
    keep = out.keep.sum(axis=2)
    for tone, counts in kept.items():
        assert keep[tone].tolist() == counts, (tone, keep[tone].tolist())
    assert out.lane_valid[3].tolist() == [False] * N_STREAM and out.users[3].tolist() == [6, 7, 8, 9][:N_STREAM]


@test
def vector_files_roundtrip():
    rng = np.random.default_rng(19)
    scenario = vectors.Scenario("roundtrip")
    scenario.write_ru([hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (2, 2, 2, 2))])
    scenario.commit()
    scenario.channel(channel_for(rng))
    scenario.data(short_symbol(rng, 40, mark=True, ppdu=True, phase=0x1234, slope=-5))
    scenario.drain()
    with tempfile.TemporaryDirectory() as folder:
        path = scenario.write_files(folder)
        lines = (path / "llr_expected.hex").read_text().split("\n")
        assert len([line for line in lines if line]) == 40
        assert not vectors.compare_files(path / "llr_expected.hex", path / "llr_expected.hex")
        rows = vectors.read_llr_file(path / "llr_expected.hex")
        out = scenario.outputs()
        for n in (0, 7, 39):
            assert np.array_equal(vectors.unpack_llr(rows[n][0]), out.llr[n])
            assert rows[n][2] & (N_TONE - 1) == n and (rows[n][2] >> pkg.LU_PPDU) & 1 == (n == 0)
        data = (path / "data_beats.hex").read_text().split("\n")[0].split()
        assert int(data[0], 16) == 0x1234 << 4 | (0x10000 - 5) << 20 | 0b1110
        ch = (path / "ch_beats.hex").read_text().split("\n")[0].split()
        assert ch[0] == "1" and len(ch[2]) == {2: 28, 4: 100, 8: 196}[N_RX]
        assert len(data[2]) == {2: 12, 4: 24, 8: 48}[N_RX]
        assert (path / "apb.txt").read_text().split("\n")[-2] == "end"


@test
def beat_layouts():
    # channel beat: H[r][c] at bits 24 (N_STREAM r + c), real part low, noise code on top; data beat: sample r at 24 r
    assert (pkg.CH_TDATA_W, pkg.DATA_TDATA_W) == {2: (112, 48), 4: (400, 96), 8: (784, 192)}[N_RX]
    h = np.zeros((1, N_RX, N_STREAM, 2), dtype=np.int64)
    h[0, N_RX - 1, N_STREAM - 1] = [-2048, 1]
    h[0, 1, 0] = [5, -1]
    beats = hm.ChannelBeats(h, 0xBEEF, True, True)
    value = beats.tdata(0)
    assert value >> pkg.CH_TDATA_W == 0 and value >> (pkg.CH_TDATA_W - 16) == 0xBEEF
    assert value & ((1 << (pkg.CH_TDATA_W - 16)) - 1) == 0x001800 << 24 * (N_RX * N_STREAM - 1) | 0xFFF005 << 24 * N_STREAM
    y = np.zeros((1, N_RX, 2), dtype=np.int64)
    y[0, N_RX - 1] = [-1, -2048]
    y[0, 0] = [7, 0]
    value = hm.DataBeats.symbol(y).tdata(0)
    assert value == 0x800FFF << 24 * (N_RX - 1) | 7 and value >> pkg.DATA_TDATA_W == 0


@test
def full_scale_columns_keep_the_flag_low():
    scenario = scenarios.full_scale_columns(1)
    model = scenario.model
    assert not model.irq_status >> hm.IRQ_SATURATION & 1 and model.counters[hm.C_SATURATIONS] == 0
    assert model.last_counters[hm.C_SATURATIONS] == 0 and model.last_counters[hm.C_SETS] == 1
    channels = [beats.h for beats in scenario.channel_beats]
    assert all(((h == -2048).all(axis=(1, 3)).sum(axis=1) >= 2).all() for h in channels)
    reads = [line for line in scenario.commands if line.startswith("read 00c") or line.startswith("read 11c")]
    assert len(reads) >= 4 and all(line.split()[2] == "00000000" for line in reads)
    out = scenario.outputs()
    assert len(out) == 4 * N_TONE and not out.no_channel.any()


@test
def noise_free_scenario_decodes():
    # the qam4096 scenario at the largest constellation of the build
    largest = max(code for code in MODS if code <= hm.MOD_QAM4K)
    scenario = scenarios.qam4096(3, largest, "noise_free_largest")
    assert all(bits is not None for bits in scenario.sent_bits)
    for out, sent in zip(scenario.llr_beats, scenario.sent_bits):
        kept = out.keep & ~out.no_channel[:, None, None]
        assert kept.sum() == N_STREAM * 2 * pkg.BITS_AXIS_MAX * int((~scenarios.SKIPPED).sum())
        assert np.array_equal((out.llr < 0)[kept], (sent == 1)[kept])


@test
def noise_free_all_decodes_every_constellation():
    scenario = scenarios.noise_free_all(1)
    assert all(bits is not None for bits in scenario.sent_bits)
    samples = np.concatenate([beats.y for beats in scenario.data_beats])
    assert np.abs(samples).max() < 2047
    codes, streams = set(), set()
    for beats, out, sent in zip(scenario.data_beats, scenario.llr_beats, scenario.sent_bits):
        modulation, counts = scenarios.tone_config(scenario)
        kept = out.keep & ~out.no_channel[:, None, None]
        assert np.array_equal((out.llr < 0)[kept], (sent == 1)[kept])
        active = ~beats.skip
        codes |= set(np.unique(modulation[active][out.lane_valid[active]]).tolist())
        streams |= set(counts[active].tolist())
    assert codes == {code for code in MODS if code <= hm.MOD_QAM4K} and streams == set(range(1, N_STREAM + 1))


@test
def ppdu_boundary_events_and_counters():
    scenario = scenarios.ppdu_boundary(1)
    model = scenario.model
    assert not any(bank.overflow.any() for bank in model.banks if bank.overflow is not None)
    first, second, cut, third, fourth = scenario.llr_beats
    assert first.no_channel.all() and first.last[-1] and not cut.last[-1]
    for start in (second, third):
        assert start.ppdu[0] and start.saturated[0] and start.clipped[0]
    assert cut.saturated[-1] and cut.clipped[-1]

    # the first ppdu as read during the second, the second as read during the third, the third at the end
    lines = scenario.commands
    assert "read 140 00000001 ffffffff 0 0" in lines and "read 150 00000001 ffffffff 0 0" in lines
    assert f"read 154 {N_TONE:08x} ffffffff 0 0" in lines and "read 14c 00000000 ffffffff 0 0" in lines
    assert "read 158 00000000 00000000 0 1" in lines
    assert model.last_counters[:6] == [2, N_TONE + scenarios.BOUNDARY_CUT, 1, 1, 0, 0]
    assert model.counters[:6] == [2, 2 * N_TONE, 0, 1, 1, 1]
    assert model.last_counters[hm.C_CLIPS] == int(second.clipped.sum() + cut.clipped.sum())
    assert model.counters[hm.C_SATURATIONS] == int(third.saturated.sum() + fourth.saturated.sum())


@test
def deadline_bits_left_to_the_testbench():
    rng = np.random.default_rng(24)
    scenario = vectors.Scenario("timing")
    scenario.write_ru([hm.ru_entry(0, True, True, 1, (1, 0, 0, 0), (1, 0, 0, 0))])
    scenario.write(hm.A_DEADLINE, 500)
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.commit()
    scenario.data(short_symbol(rng, 3, mark=True, ppdu=True))
    scenario.write(hm.A_DEADLINE, 0)
    scenario.write_ru([hm.ru_entry(0, True, True, 1, (1, 0, 0, 0), (1, 0, 0, 0))])
    scenario.commit()
    scenario.data(short_symbol(rng, 2))
    scenario.data(short_symbol(rng, 2, mark=True, ppdu=True))
    assert scenario.model.symbol_deadlines == [500, 500, 0]
    scenario.read(hm.A_IRQ_STATUS)
    scenario.read(hm.A_IRQ_STATUS, 0x3)
    scenario.read(hm.A_COUNT + 4 * hm.C_DEADLINE)
    scenario.read(hm.A_COUNT + 4 * hm.C_SYMBOLS)
    scenario.check_irq()
    assert scenario.commands[-5:] == [
        "read 00c 00000003 fffffff3 0 1", "read 00c 00000003 00000003 0 0", "read 118 00000000 00000000 0 1",
        "read 100 00000001 ffffffff 0 0", "irq 1 1f"]
    with tempfile.TemporaryDirectory() as folder:
        path = scenario.write_files(folder)
        assert (path / "deadlines.txt").read_text().split() == ["500", "500", "0"]


@test
def deadline_scenario_edges():
    scenario = scenarios.deadline(1)
    values = scenario.model.symbol_deadlines
    assert values[:6] == [pkg.N_TONE - 2 + pkg.LATENCY + scenarios.STRETCH_MARGIN] * 6
    assert values[6:] == [scenarios.EDGE_TONES - 2 + pkg.LATENCY] * 11
    lengths = [int(line.split()[1]) for line in scenario.commands if line.startswith("data")]
    assert lengths == [pkg.N_TONE] * 6 + [scenarios.EDGE_TONES - 1, scenarios.EDGE_TONES, scenarios.EDGE_TONES + 1, 7, 3]
    assert sum(line.endswith(" 1") for line in scenario.commands if line.startswith("read")) == 15


@test
def walk_scenarios_after_framing_errors():
    scenario = scenarios.framing_walk(1)
    out = scenario.outputs()
    commits = [event for event in scenario.model.events if event[0] == "commit"]
    assert [copy for _, copy in commits] == [1, 0, 1, 0, 1, 0, 1, 0]
    starts = np.flatnonzero(out.tone == 0)
    second_table = [hm.ru_fields(value)["users"] for value in scenarios.WALK_TABLES[2]]
    entry_one = [n for n in starts if out.users[n].tolist() == second_table[1]]
    assert len(entry_one) >= 6 and all(out.ru_index[n] == 1 for n in entry_one)
    assert np.diff(starts).min() == 1

    for name in ("framing_walk", "framing_random"):
        scenario = scenarios.SCENARIOS[name](1)
        lines = scenario.commands
        beats = hm.DataBeats.concat(scenario.data_beats)
        position = 0
        for n, line in enumerate(lines):
            if line.startswith("sync") and lines[n + 1].startswith("write"):
                assert lines[n + 1].startswith("write 004 00000001 f ") and lines[n + 2].startswith("data")
                ppdu_start = beats.start[position] and beats.mark[position] and beats.ppdu[position]
                if lines[n - 1] == "settle 0":
                    assert not ppdu_start
                else:
                    assert ppdu_start and lines[n + 1] == "write 004 00000001 f 1"
            elif line.startswith("sync"):
                assert lines[n + 1].startswith("data") and lines[n + 2] == "write 004 00000001 f 0"
            if line.startswith("data"):
                position += int(line.split()[1])
    gaps = np.diff(np.flatnonzero(beats.start))
    assert (gaps == 1).sum() > 10 and len([e for e in scenario.model.events if e[0] == "commit"]) > 10


@test
def registered_readiness_rules():
    rng = np.random.default_rng(25)
    scenario = vectors.Scenario("ingress")
    scenario.write_ru([hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    scenario.commit()
    h = scenarios.rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, 4))
    model = scenario.model
    scenario.data(short_symbol(rng, 4, mark=True, ppdu=True))
    assert model.beat_needs == [1, 1, 3, 3]

    # a start inside a symbol on a set of a few beats: tones 0 and 1 without channel, then trailing
    open_symbol = short_symbol(rng, 6)
    open_symbol.last[-1] = False
    scenario.data(open_symbol)
    fresh = scenarios.rayleigh(rng, 300.0)
    scenario.channel(scenarios.partial_set(fresh, 4, 0, 10))
    missing = model.counters[hm.C_MISSING]
    out = scenario.data(short_symbol(rng, 8, mark=True))
    assert out.no_channel.tolist() == [True, True] + [False] * 6
    assert model.counters[hm.C_MISSING] == missing + 2 and model.status() & 0x77 in (0x40, 0x04)
    assert model.beat_needs[-8:] == [-1, -1] + [N_TONE + (t | 1) for t in range(2, 8)]
    try:
        scenario.data(short_symbol(rng, 12))
    except hm.ModelError:
        pass
    else:
        raise AssertionError("a tone past the received beats must be refused")

    # the rest of the set may follow in another call
    model.in_symbol = False
    scenario.channel(scenarios.partial_set(fresh, 4, 10, N_TONE - 10, last=True))
    assert model.banks[model.active_bank].state == hm.ACTIVE and model.counters[hm.C_SETS] == 1

    # a held claim: the cut counts one framing error, the mark misses, the first beat claims afterwards
    framing = model.counters[hm.C_FRAMING]
    scenario.channel(scenarios.partial_set(scenarios.rayleigh(rng, 300.0, 5), 4, 0, 5))
    model.hold_discard()
    out = scenario.data(short_symbol(rng, 4, mark=True))
    assert not out.no_channel.any() and model.counters[hm.C_FRAMING] == framing + 2
    assert model.beat_needs[-4] == model.channel_beats
    first = hm.ChannelBeats(scenarios.rayleigh(rng, 300.0, 1), 4, True, True)
    scenario.channel(first)
    assert model.counters[hm.C_FRAMING] == framing + 2
    assert model.banks[1 - model.active_bank].state == hm.INVALID


# a priori pairing
def pairing_commit(block, enable, wait=0):
    """One RU entry and AP_ENABLE set or clear, committed for the next PPDU start, and with the enable set an
    AP_ARM write."""
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    assert not block.write(hm.A_APRIORI, int(enable) | wait << hm.AP_WAIT_SHIFT | 0x1000 << hm.AP_GAIN_SHIFT)
    assert not block.write(hm.A_CTRL, hm.CTRL_COMMIT)
    if enable:
        assert not block.write(hm.A_CTRL, hm.CTRL_AP_ARM)


def pairing_block(rng, enable=True, wait=0):
    block = hm.Block()
    block.write(hm.A_IRQ_ENABLE, hm.IRQ_BITS)
    pairing_commit(block, enable, wait)
    block.channel(channel_for(rng))
    return block


def tagged(ppdu, symbol, tones, last=False):
    """A priori beats of the listed tones, byte 0 of lane 0 the tone plus 1 and byte 1 the symbol, with TLAST
    on the final beat when last is set."""
    tones = np.atleast_1d(np.asarray(tones, dtype=np.int64))
    llr = np.zeros((len(tones), N_STREAM, LANE_LLR), dtype=np.int64)
    llr[:, 0, 0] = tones % 100 + 1
    llr[:, 0, 1] = symbol % 100
    final = np.zeros(len(tones), dtype=bool)
    final[-1] = last
    return hm.AprioriBeats(llr, True, ppdu, symbol, tones, final)


def numbered(rng, count, ppdu_number, symbol_number, **flags):
    """A short data symbol whose beats carry the given tag fields."""
    return short_symbol(rng, count, ppdu_number=ppdu_number, symbol_number=symbol_number, **flags)


def refused(action):
    try:
        action()
    except hm.ModelError:
        return True
    return False


@test
def apriori_tags_and_tuser_layout():
    assert pkg.AP_TUSER_W == (28 if pkg.REDUCED_BUILD else 32) and pkg.PPDU_NUM_W == 4 and pkg.DATA_TUSER_W == 56
    tone_w = 8 if pkg.REDUCED_BUILD else 12
    beats = hm.AprioriBeats(np.zeros((1, N_STREAM, LANE_LLR)), True, 0xA, 0x1234, 0x5, True)
    assert beats.tuser(0) == 0xA << (tone_w + 16) | 0x1234 << tone_w | 0x5
    beats = hm.AprioriBeats(np.zeros((1, N_STREAM, LANE_LLR)), True, 0x1B, 0x1FFFF, N_TONE + 3)
    assert beats.tag(0) == (0xB, 0xFFFF, 3)

    # data TUSER: symbol number in bits 51:36 and PPDU number in bits 55:52, at every build
    data = hm.DataBeats.symbol(np.zeros((2, N_RX, 2)), symbol_number=0xBEEF, ppdu_number=0x1C)
    assert data.tuser(1) == 0xBEEF << 36 | 0xC << 52 and data.tuser(0) == data.tuser(1) | 1 << 1

    # tone within a symbol, symbol within a PPDU, PPDUs 1 to 7 above later and 8 to 15 above earlier
    order = hm.tag_order
    assert order((3, 2, 1), (3, 2, 1)) == 0 and order((3, 2, 2), (3, 2, 1)) == 1 and order((3, 1, 4000), (3, 2, 0)) == -1
    for distance in range(1, 16):
        for base in (0, 5, 15):
            assert order(((base + distance) % 16, 0, 0), (base, 9, 9)) == (1 if distance <= 7 else -1), (distance, base)

    # so a PPDU 8 away is earlier from either side
    assert order((8, 0, 0), (0, 0, 0)) == order((0, 0, 0), (8, 0, 0)) == -1


@test
def pairing_tags_come_from_the_data_port():
    rng = np.random.default_rng(40)
    block = pairing_block(rng, enable=False)
    short = N_TONE // 16

    def tags(out):
        return sorted({(int(p), int(s)) for p, s, _ in out.pair_tag})

    # the tag fields of a start beat hold for its symbol, whatever the later beats carry
    beats = numbered(rng, short, 3, 77, mark=True, ppdu=True)
    beats.ppdu_number[1:] = 5
    beats.symbol_number[1:] = 9
    out = block.data(beats)
    assert tags(out) == [(3, 77)] and out.pair_tag[:, 2].tolist() == list(range(short)) and block.current_ppdu == 3
    assert out.symbol.tolist() == [0] * short

    # a start inside a symbol is a cut-in symbol, which takes no beat unless its fields are above the cut one's
    cut = numbered(rng, 2 * short, 3, 78)
    cut.start[short] = True
    out = block.data(cut)
    assert tags(out) == [(3, 78)] and out.pair_tag[short].tolist() == [3, 78, 0] and block.cut_not_above
    cut = numbered(rng, 2 * short, 3, 79)
    cut.start[short] = True
    cut.symbol_number[short:] = 80
    out = block.data(cut)
    assert tags(out) == [(3, 79), (3, 80)] and block.cut_in and not block.cut_not_above

    # the LLR port keeps its own count, and the current PPDU is the last start beat's, any start
    assert out.symbol[short:].tolist() == [4] * short
    block.data(numbered(rng, 2, 6, 0))
    assert block.current_ppdu == 6
    block.data(numbered(rng, 2, 4, 0, mark=True, ppdu=True))
    assert block.current_ppdu == 4

    # beats outside a symbol carry no tag, and reset takes the current PPDU as 0
    stray = numbered(rng, 5, 9, 9)
    stray.start[:] = False
    assert len(block.data(stray)) == 0 and block.current_ppdu == 4
    block.reset()
    assert block.current_ppdu == 0 and block.apriori_pairing.last_left is None


@test
def pairing_joins_and_drops():
    rng = np.random.default_rng(41)
    block = pairing_block(rng)
    tones = 8

    # symbol 0: a stale beat of PPDU 15 ahead, tone 4 missing, a repeated tone 3 and a late tone 1 after it
    block.apriori(hm.AprioriBeats.concat([tagged(15, 9, 9), tagged(0, 0, range(4)), tagged(0, 0, [3, 1]),
                                          tagged(0, 0, range(5, tones))]))
    out = block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
    assert out.ap_source.tolist() == [1, 2, 3, 4, -1, 7, 8, 9]
    assert block.apriori_needs == [1, 2, 3, 4, 7, 7, 8, 9]
    assert out.ap_llr[:, 0, 0].tolist() == [1, 2, 3, 4, 0, 6, 7, 8] and not out.ap_llr[4].any()
    pairing = block.apriori_pairing
    assert (pairing.dropped, pairing.joined, pairing.waiting) == (3, 7, 0)
    assert block.counters[hm.C_APRIORI] == 1 and block.irq_status >> hm.IRQ_APRIORI & 1 and block.irq

    # symbol 1 misses tones 1 to 4 and counts one event; symbol 2 has no stream at all and counts one; a
    # data symbol without its start bit (symbol 3) leaves its stream to be dropped by symbol 4
    block.apriori(hm.AprioriBeats.concat([tagged(0, 1, [0, 5, 6, 7]), tagged(0, 3, range(tones)), tagged(0, 4, range(tones))]))
    out = block.data(numbered(rng, tones, 0, 1))
    assert (out.ap_source >= 0).tolist() == [True, False, False, False, False, True, True, True]
    assert block.counters[hm.C_APRIORI] == 2
    out = block.data(numbered(rng, tones, 0, 2))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 3
    assert block.apriori_needs[-tones:] == [block.apriori_needs[-1]] * tones
    lost = numbered(rng, tones, 0, 3)
    lost.start[0] = False
    assert len(block.data(lost)) == 0
    dropped = pairing.dropped
    out = block.data(numbered(rng, tones, 0, 4))
    assert (out.ap_source >= 0).all() and out.ap_llr[:, 0, 1].tolist() == [4] * tones
    assert pairing.dropped == dropped + tones and block.counters[hm.C_APRIORI] == 3

    # PPDU 0's stream ends with symbol 4, without TLAST: symbols 5 and 6 take zero bytes from PPDU 1's head,
    # one event each, and PPDU 1, whose stream is longer than its data, joins its own
    block.apriori(hm.AprioriBeats.concat([tagged(1, 0, range(tones)), tagged(1, 1, range(tones)), tagged(1, 2, range(3), True)]))
    for number in (5, 6):
        assert (block.data(numbered(rng, tones, 0, number)).ap_source < 0).all()
    assert block.counters[hm.C_APRIORI] == 5
    for number in range(2):
        out = block.data(numbered(rng, tones, 1, number, mark=number == 0, ppdu=number == 0))
        assert (out.ap_source >= 0).all() and out.ap_llr[:, 0, 1].tolist() == [number] * tones
    assert block.last_counters[hm.C_APRIORI] == 5 and block.counters[hm.C_APRIORI] == 0

    # the rest of PPDU 1's stream is dropped when the next PPDU starts, before any a priori beat decides it,
    # and a beat of a symbol the data side has passed is dropped, with no event
    dropped = pairing.dropped
    block.apriori(hm.AprioriBeats.concat([tagged(2, 0, range(4)), tagged(2, 0, 2), tagged(2, 1, range(4), True)]))
    out = block.data(numbered(rng, 4, 2, 0, mark=True, ppdu=True))
    assert pairing.dropped == dropped + 3 and (out.ap_source >= 0).all()
    out = block.data(numbered(rng, 4, 2, 1))
    assert (out.ap_source >= 0).all() and pairing.dropped == dropped + 4 and block.counters[hm.C_APRIORI] == 0

    # after a reset the current PPDU is 0, so a stream of PPDU 9 given before its start beat may be dropped on
    # arrival, and one of PPDU 7 may not
    for ppdu, dropped_first in ((9, True), (7, False)):
        early = pairing_block(rng)
        early.apriori(tagged(ppdu, 0, range(4), True))
        assert refused(lambda: early.data(numbered(rng, 4, ppdu, 0, mark=True, ppdu=True))) == dropped_first, ppdu

    # a beat of an earlier PPDU is dropped whatever the enable, one of the current PPDU stays
    block.apriori(hm.AprioriBeats.concat([tagged(1, 5, 0), tagged(2, 1, 3)]))
    assert block.apriori_left() == 1
    scenario = vectors.Scenario("left_over")
    scenario.model = block
    with tempfile.TemporaryDirectory() as folder:
        assert refused(lambda: scenario.write_files(folder)), "an a priori beat that is never taken must be refused"


@test
def pairing_tlast_ends_a_stream():
    rng = np.random.default_rng(44)
    tones = 6

    # a stream that ends with TLAST before its data gives the rest of the PPDU zero bytes without waiting,
    # one event a symbol, and the next PPDU joins its own stream
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(tones)), tagged(0, 1, range(3), True)]))
    block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
    out = block.data(numbered(rng, tones, 0, 1))
    assert (out.ap_source >= 0).tolist() == [True] * 3 + [False] * (tones - 3)
    assert block.apriori_needs[-3:] == [tones + 2] * 3
    out = block.data(numbered(rng, tones, 0, 2))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 2
    block.apriori(tagged(1, 0, range(tones), True))
    out = block.data(numbered(rng, tones, 1, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.last_counters[hm.C_APRIORI] == 2

    # without TLAST the data beat waits for a beat of a higher tag
    block = pairing_block(rng)
    block.apriori(tagged(0, 0, range(3)))
    assert refused(lambda: block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True)))

    # a TLAST beat of another PPDU does not end the stream of this one
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(15, 0, 0, True), tagged(0, 0, range(3))]))
    assert refused(lambda: block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True)))

    # a TLAST inside a PPDU's stream leaves the next tone to timing: zero bytes if the slice is empty first,
    # joined if the next beat is there
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(3), True), tagged(0, 0, range(3, tones))]))
    assert refused(lambda: block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True)))
    block = pairing_block(rng)
    block.apriori(tagged(0, 0, range(3), True))
    block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
    assert refused(lambda: block.apriori(tagged(0, 0, range(4, tones))))
    block = pairing_block(rng)
    block.apriori(tagged(0, 0, range(3), True))
    block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
    block.apriori(tagged(1, 0, range(tones), True))
    assert block.counters[hm.C_APRIORI] == 1


@test
def pairing_events_and_enable():
    rng = np.random.default_rng(42)
    block = pairing_block(rng)
    tones = 6

    # a start bit set by mistake: the cut-in symbol takes no beat and uses zero bytes, one event on its tone
    # 0, and the rest of the cut symbol's stream is dropped when the next symbol is considered
    block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(tones)), tagged(0, 1, range(tones))]))
    cut = numbered(rng, 2 * tones, 0, 0, mark=True, ppdu=True)
    cut.start[3] = True
    out = block.data(cut)
    assert (out.ap_source >= 0).tolist() == [True] * 3 + [False] * (2 * tones - 3)
    assert block.apriori_needs == [0, 1, 2] + [-1] * (2 * tones - 3)
    assert block.counters[hm.C_APRIORI] == 1 and ("apriori_framing", (0, 0, 0)) in block.events
    assert block.counters[hm.C_FRAMING] == 2 and block.apriori_pairing.waiting == 2 * tones - 3
    out = block.data(numbered(rng, tones, 0, 1))
    assert out.ap_source.tolist() == list(range(tones, 2 * tones)) and block.apriori_pairing.dropped == 3

    # a start beat of another symbol cuts symbol 2 short: its tone 0 takes zero bytes without looking at the
    # slice (one event), its later tones join, and the cut symbol's remaining beats are dropped
    block.apriori(hm.AprioriBeats.concat([tagged(0, 2, range(tones)), tagged(0, 3, range(2 * tones))]))
    cut = numbered(rng, 2 * tones, 0, 2)
    cut.start[2] = True
    cut.symbol_number[2:] = 3
    out = block.data(cut)
    assert out.ap_source.tolist() == [12, 13, -1] + list(range(19, 19 + 2 * tones - 3))
    assert block.apriori_needs[-(2 * tones - 2):] == [-1] + list(range(19, 19 + 2 * tones - 3))
    assert block.counters[hm.C_APRIORI] == 2 and ("apriori_framing", (0, 3, 0)) in block.events

    # a PPDU start decided by a higher head counts its event toward the new PPDU
    block.apriori(tagged(1, 0, range(1, tones)))
    out = block.data(numbered(rng, tones, 1, 0, mark=True, ppdu=True))
    assert out.ap_source[0] == -1 and (out.ap_source[1:] >= 0).all()
    assert block.last_counters[hm.C_APRIORI] == 2 and block.counters[hm.C_APRIORI] == 1

    # a commit that clears the enable applies to its PPDU start, which takes no beat, and beats of a later
    # PPDU stay while the enable is clear
    pairing_commit(block, False)
    assert block.apriori_enable_term
    block.apriori(tagged(3, 0, range(tones)))
    out = block.data(numbered(rng, tones, 2, 0, mark=True, ppdu=True))
    assert (out.ap_source < 0).all() and not out.ap_llr.any() and block.apriori_needs[-tones:] == [-1] * tones
    assert not block.apriori_enable_term and block.apriori_left() == tones

    # a cut-in symbol with the enable clear counts nothing
    cut = numbered(rng, 2 * tones, 2, 1)
    cut.start[2] = True
    block.data(cut)
    assert block.counters[hm.C_APRIORI] == 0

    # the commit that sets the enable again applies to its own PPDU start, which joins its stream
    pairing_commit(block, True)
    out = block.data(numbered(rng, tones, 3, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.counters[hm.C_APRIORI] == 0 and block.apriori_left() == 0

    # the flag clears by W1C. A reset discards a priori beats given and not taken, but they may still be
    # presented after it, so the COMMIT write that arms the port must wait until they are taken
    block.write(hm.A_IRQ_STATUS, 1 << hm.IRQ_APRIORI)
    assert not block.irq_status >> hm.IRQ_APRIORI & 1
    block.apriori(tagged(4, 0, 0))
    block.reset()
    assert block.flushing and block.apriori_left() == 0
    assert refused(lambda: pairing_commit(block, True)), "arming before the discarded beats are taken must be refused"


@test
def pairing_cut_in_not_above():
    rng = np.random.default_rng(45)
    tones = 6

    # symbol 2 cut after four tones by the start of symbol 1, in that order on both ports: every tone of the
    # cut-in symbol takes zero bytes with one event, and symbol 3 drops the rest of both streams and joins
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(0, 2, range(tones)), tagged(0, 1, range(tones)),
                                          tagged(0, 3, range(tones), True)]))
    cut = numbered(rng, 4 + tones, 0, 2, mark=True, ppdu=True)
    cut.start[4] = True
    cut.symbol_number[4:] = 1
    out = block.data(cut)
    assert (out.ap_source >= 0).tolist() == [True] * 4 + [False] * tones and block.cut_not_above
    assert block.apriori_needs[-tones:] == [-1] * tones and block.apriori_left() == 3 * tones - 4
    assert block.counters[hm.C_APRIORI] == 1 and ("apriori_framing", (0, 1, 0)) in block.events
    out = block.data(numbered(rng, tones, 0, 3))
    assert out.ap_source.tolist() == list(range(2 * tones, 3 * tones)) and block.apriori_pairing.dropped == 2 * tones - 4
    assert block.counters[hm.C_APRIORI] == 1

    # a PPDU field 8 to 15 above is below, whatever the symbol field, and one 1 to 7 above joins from tone 1
    for ppdu, joined in ((15, False), (8, False), (1, True)):
        block = pairing_block(rng)
        block.apriori(hm.AprioriBeats.concat([tagged(0, 5, range(3)), tagged(ppdu, 9, range(tones), True)]))
        cut = numbered(rng, 3 + tones, 0, 5, mark=True, ppdu=True)
        cut.start[3] = True
        cut.ppdu_number[3:] = ppdu
        cut.symbol_number[3:] = 9
        out = block.data(cut)
        assert (out.ap_source[4:] >= 0).all() == joined and (out.ap_source[4:] < 0).all() != joined, ppdu
        assert out.ap_source[3] == -1 and block.counters[hm.C_APRIORI] == 1 and block.cut_not_above != joined

    # a start of a PPDU earlier than the current one, outside a symbol, breaks the numbering
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(3, 0, range(tones)), tagged(2, 1, range(tones), True)]))
    block.data(numbered(rng, tones, 3, 0, mark=True, ppdu=True))
    assert refused(lambda: block.data(numbered(rng, tones, 2, 1)))


@test
def pairing_long_stream_through_disabled_ppdus():
    rng = np.random.default_rng(46)
    tones = 6

    # PPDU 0's stream runs two tones past its data and on through a symbol 1 that never comes. The next
    # PPDU start drops the rest whatever the enable, so after nine PPDUs with the enable clear, which make
    # field 0 later than the current PPDU 9, and after fifteen, where PPDU 16 reuses field 0, the PPDU that
    # sets the enable again joins its own beats with no event
    for disabled in (9, 15):
        block = pairing_block(rng)
        block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(tones + 2)), tagged(0, 1, range(tones), True)]))
        out = block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
        assert (out.ap_source >= 0).all() and block.apriori_left() == tones + 2
        pairing_commit(block, False)
        for number in range(1, disabled + 1):
            out = block.data(numbered(rng, tones, number % 16, 0, mark=True, ppdu=True))
            assert (out.ap_source < 0).all() and block.apriori_left() == 0
        assert block.apriori_pairing.dropped == tones + 2
        pairing_commit(block, True)
        field = (disabled + 1) % 16
        block.apriori(hm.AprioriBeats.concat([tagged(field, 0, range(tones)), tagged(field, 1, range(tones), True)]))
        for symbol in range(2):
            out = block.data(numbered(rng, tones, field, symbol, mark=symbol == 0, ppdu=symbol == 0))
            assert out.ap_source.tolist() == list(range(2 * tones + 2 + symbol * tones, 3 * tones + 2 + symbol * tones))
        assert block.counters[hm.C_APRIORI] == 0 and block.last_counters[hm.C_APRIORI] == 0
        assert block.apriori_pairing.dropped == tones + 2 and block.apriori_left() == 0

    # a stream that does not wait for the data may be presented once the beat two places before it has left,
    # here at PPDU 1, when field 10 is earlier and its heads are dropped on arrival
    block = pairing_block(rng)
    block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(tones + 2)), tagged(0, 1, range(tones), True)]))
    block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
    pairing_commit(block, False)
    for number in range(1, 10):
        block.data(numbered(rng, tones, number, 0, mark=True, ppdu=True))
    pairing_commit(block, True)
    block.apriori(tagged(10, 0, range(tones), True), waits=False)
    assert refused(lambda: block.data(numbered(rng, tones, 10, 0, mark=True, ppdu=True)))


@test
def ap_framing_scenario_cases():
    scenario = scenarios.ap_framing(1)
    model = scenario.model
    # every data beat takes a cycle, and a dropped a priori beat about one more while a data head waits for it,
    # because the a priori port takes one beat a cycle
    data = sum(len(beats) for beats in scenario.data_beats)
    cycles = data + model.apriori_pairing.dropped
    print(f"    {data} data beats, {model.apriori_pairing.dropped} a priori beats dropped, "
          f"{model.apriori_pairing.joined} joined, about {cycles / N_TONE:.1f} symbols of cycles")
    # only the shipped builds run the scenario, and its short PPDUs of fixed length weigh more at 256 tones
    assert cycles <= 12 * N_TONE or pkg.REDUCED_BUILD

    # four events in PPDU 0, none in PPDU 1, two in each delivery variant, none in PPDUs 5 to 14 and one on
    # the lower cut-in symbol of PPDU 15
    events = [tag for kind, tag in model.events if kind == "apriori_framing"]
    variant = [(ppdu, 0, scenarios.tones_of(50)) for ppdu in (2, 3, 4)]
    variant = [tag for first in variant for tag in (first, (first[0], 1, scenarios.VARIANT_END))]
    assert events == [(0, 2, 0), (0, 4, N_TONE - scenarios.FRAMING_TAIL), (0, 5, 0), (0, 7, 0)] + variant + \
        [(15, 0, 0)], events
    assert model.apriori_left() == 0 and model.irq_status >> hm.IRQ_APRIORI & 1 == 0

    # the variants are delivered early (the stream ahead, then a gap before the data), level and late
    lines = scenario.commands
    starts = [n for n, line in enumerate(lines) if line.startswith("apriori")][-5:-2]
    assert lines[starts[0]].endswith(" 0 0") and lines[starts[0] + 1 : starts[0] + 3] == ["drain", f"idle {scenarios.VARIANT_GAP}"]
    assert lines[starts[1] - 1] == "meet 2" and lines[starts[1]].endswith(" 0 0")
    assert lines[starts[2]].endswith(f" {scenarios.VARIANT_GAP} 1")
    assert len(scenario.equal_outputs) == 2 and all(first.keep.any() for first, _ in scenario.equal_outputs)

    # TLAST only on the last beat of each PPDU's stream
    beats = hm.AprioriBeats.concat(scenario.apriori_beats)
    ends = np.flatnonzero(beats.last)
    assert [beats.tag(n) for n in ends] == [(0, 8, scenarios.FRAMING_EXTRA - 1), (1, 0, N_TONE - 1)] + \
        [(ppdu, 1, scenarios.VARIANT_END - 1) for ppdu in (2, 3, 4)] + \
        [(5, 1, scenarios.LONG_TONES - 1), (15, 2, scenarios.LONG_TONES - 1)]

    # the PPDUs after the variants: the long stream's PPDU, the disabled ones numbered on, and PPDU 15 with
    # its lower cut-in symbol after an idle data port
    out = scenario.outputs()
    tail = out.pair_tag[-(2 * scenarios.LONG_TONES + scenarios.LONG_DISABLED * scenarios.DISABLED_TONES +
                          scenarios.LOWER_CUT + scenarios.LOWER_TONES + scenarios.LONG_TONES):]
    assert sorted({int(tag[0]) for tag in tail}) == list(range(5, 16))
    assert lines[starts[2] + 1 :].count("apriori") == 0 and [line for line in lines if line.startswith("apriori")][-1].endswith(" 0 1")
    cut = lines.index(f"idle {scenarios.LOWER_IDLE}")
    assert lines[cut - 1] == f"data {scenarios.LOWER_CUT}" and lines[cut + 1] == f"data {scenarios.LOWER_TONES}"
    zero = (out.ap_source[-(scenarios.LOWER_TONES + scenarios.LONG_TONES):] < 0).tolist()
    assert zero == [True] * scenarios.LOWER_TONES + [False] * scenarios.LONG_TONES

    # a priori bytes one tone off give other LLRs on most tones, so a join one beat off fails the comparison
    rng = np.random.default_rng(43)
    block = hm.Block()
    small_table(block, scenarios.all_streams(hm.MOD_QAM16))
    assert not block.write(hm.A_GAIN, scenarios.AP_GAIN) and not block.write(hm.A_APRIORI, 1 | 0x4000 << hm.AP_GAIN_SHIFT)
    block.write(hm.A_CTRL, 1)
    block.write(hm.A_CTRL, hm.CTRL_AP_ARM)
    h = scenarios.rayleigh(rng, 300.0)
    block.channel(hm.ChannelBeats.channel_set(h, scenarios.AP_NV))
    count = min(N_TONE, 512)
    llr, keep = scenarios.apriori_random(rng, count + 1)
    x = scenarios.random_symbols(rng, hm.MOD_QAM16, N_STREAM)
    y = scenarios.received(rng, h, x, scenarios.AP_NOISE)[:count]
    outs = []
    for number, shift in enumerate((0, 1)):
        block.apriori(scenarios.apriori_symbol(llr[shift : count + shift], keep[shift : count + shift], number))
        outs.append(block.data(hm.DataBeats.symbol(y, mark=True, ppdu=True, ppdu_number=number)))
    differ = (outs[0].llr != outs[1].llr).any(axis=(1, 2)).mean()
    print(f"    a one-beat shift changes the LLRs of {100 * differ:.0f} percent of the tones")
    assert differ > 0.8


@test
def ap_reset_scenario_cases():
    scenario = scenarios.ap_reset(1)
    model = scenario.model
    lines = scenario.commands
    assert lines[0] == f"apriori {scenarios.RESET_SHORT} 0 0" and lines[1] == "sync 2"
    stale, fresh = scenario.apriori_beats
    assert stale.tag(0) == fresh.tag(0) == (1, 0, 0) and len(stale) == scenarios.RESET_SHORT
    assert model.apriori_discarded == scenarios.RESET_SHORT and model.apriori_pairing.dropped == 0
    assert model.counters[hm.C_APRIORI] == 0 and not model.flushing

    # STATUS bit 11 reads 1 until the AP_ARM write, which waits for the discarded beats
    status = [int(line.split()[2], 16) for line in lines if line.startswith("read 008")]
    assert [value >> hm.STATUS_FLUSHING & 1 for value in status] == [1, 1, 0, 0]
    arming = lines.index("apriori_done")
    assert lines[arming - 1] == "write 004 00000001 f 0" and lines[arming + 2] == "write 004 00000002 f 0"
    assert lines[arming + 4] == f"apriori {2 * N_TONE} 0 1"
    out = scenario.outputs()
    assert (out.ap_source[: scenarios.RESET_SHORT] < 0).all() and (out.ap_source[scenarios.RESET_SHORT :] >= 0).all()


@test
def flushing_after_reset_and_arming():
    rng = np.random.default_rng(47)
    tones = 6
    block = hm.Block()
    assert block.flushing and block.status() >> hm.STATUS_FLUSHING & 1
    assert hm.APRIORI_BITS == 0x7FFF_0F01

    # beats taken while the port flushes are discarded. COMMIT does not end the flush, and AP_ARM does
    # whatever the enable and a pending commit, once the beats are taken
    block.apriori(tagged(0, 0, range(tones), True))
    assert block.apriori_discarded == tones and block.apriori_pairing.waiting == 0
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    assert not block.write(hm.A_APRIORI, 0x1000 << hm.AP_GAIN_SHIFT) and not block.write(hm.A_CTRL, 1)
    assert block.flushing
    assert block.write(hm.A_APRIORI, 1) and block.write(hm.A_CTRL, 1) and block.flushing
    block.channel(channel_for(rng))
    block.data(numbered(rng, 2, 0, 0, mark=True, ppdu=True))
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    assert not block.write(hm.A_APRIORI, 1 | 3 << hm.AP_WAIT_SHIFT | 0x1000 << hm.AP_GAIN_SHIFT)
    assert block.read(hm.A_APRIORI)[0] == 0x1000_0301
    assert not block.write(hm.A_CTRL, 1) and block.flushing
    assert refused(lambda: block.write(hm.A_CTRL, 2))
    block.apriori_settled()
    assert block.write(hm.A_CTRL, 3) and block.flushing
    assert not block.write(hm.A_CTRL, 2) and not block.flushing
    assert block.status() >> 10 & 3 == 1
    assert [hm.wait_limit(code) for code in (0, 1, 3, 15)] == [0, 1024, 4096, 1 << 24]

    # beats that do not wait may meet beats given before the arming, so they must follow beats given after it
    assert refused(lambda: block.apriori(tagged(1, 0, 0), waits=False))
    block.apriori(tagged(1, 0, range(tones), True))
    block.apriori(tagged(2, 0, range(tones), True), waits=False)

    # PPDU 0 runs with the enable clear, and PPDU 1 applies the commit that sets it
    out = block.data(numbered(rng, tones, 0, 1))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 0 and block.apriori_left() == 2 * tones
    out = block.data(numbered(rng, tones, 1, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.counters[hm.C_APRIORI] == 0 and block.apriori_wait_limit == 4096
    out = block.data(numbered(rng, tones, 2, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.apriori_left() == 0


@test
def time_out_flushes_to_the_end_of_the_ppdu():
    rng = np.random.default_rng(48)
    tones = 6

    # a stream that stops without TLAST: the first data beat that waits on the empty slice times out at the
    # limit of AP_WAIT 1, and the rest of the PPDU and later PPDUs take zero bytes, one event a symbol
    for expected in (False, True):
        block = pairing_block(rng, wait=1)
        block.apriori(hm.AprioriBeats.concat([tagged(0, 0, range(tones)), tagged(0, 1, range(3))]))
        block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))
        if not expected:
            assert refused(lambda: block.data(numbered(rng, tones, 0, 1)))
    block.time_out()
    out = block.data(numbered(rng, tones, 0, 1))
    assert (out.ap_source >= 0).tolist() == [True] * 3 + [False] * (tones - 3)
    assert block.timeouts == [(tones + 3, 1024)] and block.apriori_needs[tones + 3] == -1
    assert block.irq_status >> hm.IRQ_AP_TIMEOUT & 1
    assert block.flushing and block.status() >> hm.STATUS_FLUSHING & 1 and not block.expect_time_out
    assert ("apriori_timeout", (0, 1, 3)) in block.events and block.counters[hm.C_APRIORI] == 1
    out = block.data(numbered(rng, tones, 0, 2))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 2 and block.irq_status >> hm.IRQ_APRIORI & 1

    # beats given while flushing are discarded, and a later PPDU with the enable set takes zero bytes
    block.apriori(tagged(1, 0, range(tones), True))
    out = block.data(numbered(rng, tones, 1, 0, mark=True, ppdu=True))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 1 and block.apriori_discarded == tones

    # armed inside PPDU 1, whose later symbols still take zero bytes with one event each, while the stream
    # given after the arming waits for PPDU 2
    block.apriori_settled()
    pairing_commit(block, True, wait=1)
    assert not block.flushing
    block.apriori(tagged(1, 2, range(2)))
    assert block.apriori_left() == 0, "heads of the flushed current PPDU are dropped"
    block.apriori(tagged(2, 0, range(tones)))
    out = block.data(numbered(rng, tones, 1, 1))
    assert (out.ap_source < 0).all() and block.counters[hm.C_APRIORI] == 2 and block.apriori_left() == tones
    out = block.data(numbered(rng, tones, 2, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.counters[hm.C_APRIORI] == 0

    # a PPDU with the enable clear after a second time-out counts nothing
    block.time_out()
    out = block.data(numbered(rng, tones, 2, 1))
    assert (out.ap_source < 0).all() and block.flushing and block.counters[hm.C_APRIORI] == 1
    pairing_commit(block, False)
    assert block.flushing
    block.data(numbered(rng, tones, 3, 0, mark=True, ppdu=True))
    assert block.counters[hm.C_APRIORI] == 0 and block.flushing

    # AP_ARM after the commit that sets the enable again ends the flush, and the PPDU start that applies it joins. The
    # start beat of a PPDU without a stream times out at the AP_WAIT of the commit it applies.
    pairing_commit(block, True)
    assert not block.flushing
    block.apriori(tagged(4, 0, range(tones), True))
    out = block.data(numbered(rng, tones, 4, 0, mark=True, ppdu=True))
    assert (out.ap_source >= 0).all() and block.counters[hm.C_APRIORI] == 0
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    assert not block.write(hm.A_APRIORI, 1 | 15 << hm.AP_WAIT_SHIFT) and not block.write(hm.A_CTRL, 1)
    block.time_out()
    start = len(block.apriori_needs)
    out = block.data(numbered(rng, tones, 5, 0, mark=True, ppdu=True))
    assert (out.ap_source < 0).all() and block.timeouts[-1] == (start, 1 << 24)
    assert block.counters[hm.C_APRIORI] == 1

    # a time-out the slice cannot take: an empty slice after TLAST decides the beat, and a time-out that no
    # beat takes leaves the scenario without a defined end
    block = pairing_block(rng, wait=1)
    block.apriori(tagged(0, 0, range(3), True))
    block.time_out()
    assert refused(lambda: block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True)))
    block = pairing_block(rng)
    block.time_out()
    assert refused(lambda: block.data(numbered(rng, tones, 0, 0, mark=True, ppdu=True))), "AP_WAIT 0 sets no limit"
    scenario = vectors.Scenario("unused_time_out")
    scenario.model = pairing_block(rng)
    scenario.time_out()
    with tempfile.TemporaryDirectory() as folder:
        assert refused(lambda: scenario.write_files(folder))


@test
def ap_timeout_scenario_cases():
    scenario = scenarios.ap_timeout(1)
    model = scenario.model
    lines = scenario.commands
    tones = scenarios.TIMEOUT_TONES

    # the time-outs: tone TIMEOUT_STOP of PPDU 0's symbol 1, and PPDU 3's start behind the looping stale stream,
    # both at AP_WAIT 1
    assert model.timeouts == [(tones + scenarios.TIMEOUT_STOP, 1024), ((5 + scenarios.TIMEOUT_AFTER) * tones, 1024)]
    assert model.last_counters[hm.C_APRIORI] == 1 + scenarios.TIMEOUT_AFTER or model.counters[hm.C_APRIORI] == 2
    assert model.apriori_pairing.joined == 4 * tones + scenarios.TIMEOUT_STOP - tones
    assert scenario.apriori_beats[-1].tag(tones) == (2, 0, 0) and len(scenario.apriori_beats[-1]) > 1024

    # both AP_ARM writes wait for the beats discarded before them, COMMIT with AP_ARM is refused while a
    # commit is pending, and STATUS bit 11 reads 1, 1, 0, 1, 1, 1, 0, 0, 1, 1
    armings = [n for n, line in enumerate(lines) if line == "apriori_done"]
    assert len(armings) == 2 and all(lines[n + 2] == "write 004 00000002 f 0" for n in armings)
    assert "write 004 00000003 f 1" in lines
    status = [int(line.split()[2], 16) >> hm.STATUS_FLUSHING & 1 for line in lines if line.startswith("read 008")]
    assert status == [1, 1, 0, 1, 1, 1, 0, 0, 1, 1], status
    flags = [int(line.split()[2], 16) for line in lines if line.startswith("read 00c")]
    assert [value >> hm.IRQ_AP_TIMEOUT & 1 for value in flags][:5] == [1, 1, 0, 0, 1]
    assert flags[0] >> hm.IRQ_APRIORI & 1 and not flags[2] >> hm.IRQ_APRIORI & 1 and flags[-1] >> hm.IRQ_APRIORI & 1


@test
def ingress_scenarios():
    scenario = scenarios.set_cut_running(1)
    out = scenario.outputs()
    cut = [n for n in range(len(out)) if out.tone[n] == 100 and out.symbol[n] in (1, 3)]
    assert [bool(out.no_channel[n]) for n in cut] == [False, True]
    assert all(out.no_channel[n + 1] for n in cut)
    assert out.no_channel[-40:].tolist() == [False] * 10 + [True] * 30
    scenario = scenarios.start_inside_fresh(1)
    out = scenario.outputs()
    starts = [n for n in np.flatnonzero(out.tone == 0) if out.no_channel[n]]
    assert len(starts) == 3 and all(out.no_channel[n + 1] for n in starts)
    scenario = scenarios.short_sets_wait(1)
    assert sum(line.startswith("meet") for line in scenario.commands) == 3
    assert not scenario.outputs().no_channel.any()
    scenario = scenarios.claim_meets_swap(1)
    assert [event for event in scenario.model.events if event[0] == "missing_channel"] == []


@test
def control_scenarios():
    scenario = scenarios.registers(1)
    lines = scenario.commands
    assert "read 018 00000000 ffffffff 1 0" in lines and "write 7fc ffffffff f 1" in lines
    assert "read 020 00000478 ffffffff 0 0" in lines and "read 020 0000ef78 ffffffff 0 0" in lines
    # first tone bits 11:8, users 2 and 3 and constellations 2 and 3 read 0 at two streams, and 6-bit axes saturate
    low, high, last = (0x11223044, 0x00120000, 0xF0120000) if pkg.REDUCED_BUILD else (0x11223344, 0x05566778, 0xFFFFFFFF)
    assert "write 828 11223344 7 1" in lines and f"read 828 {low:08x} ffffffff 0 0" in lines
    assert f"read 82c {high:08x} ffffffff 0 0" in lines and f"read ffc {last:08x} ffffffff 0 0" in lines
    assert "read 004 00000001 ffffffff 0 0" in lines and lines[-1].startswith("irq")
    latency = pkg.LATENCY | pkg.CHAINS_CODE << 16
    assert f"read 014 {latency:08x} ffffffff 0 0" in lines and "write 014 00000000 f 0" in lines
    scenario = scenarios.framing(1)
    model = scenario.model
    tones = 3 * N_TONE + scenarios.CUT_TONES + scenarios.EARLY_TONES
    assert tones == (829 if pkg.REDUCED_BUILD else 13288)
    assert model.counters[:6] == [5, tones, 1, 1, 4, N_TONE]
    # saturated LLRs at 4x4 and gain 1, none at 2x2 where K = 4 leaves many bits without a counter-hypothesis
    assert model.irq_status == (0b00001 if pkg.REDUCED_BUILD else 0b10001)
    out = scenario.outputs()
    assert out.last.sum() == 4 and len(out) == tones


@test
def speed_of_a_full_qpsk_symbol():
    rng = np.random.default_rng(20)
    block = hm.Block()
    small_table(block, [hm.ru_entry(0, True, True, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1))])
    block.write(hm.A_CTRL, 1)
    h = scenarios.rayleigh(rng, 300.0)
    block.channel(hm.ChannelBeats.channel_set(h, 16))
    x = scenarios.random_symbols(rng, 1, N_STREAM)
    y = scenarios.received(rng, h, x, 16.0, 0x2345, 77)
    start = time.time()
    out = block.data(hm.DataBeats.symbol(y, mark=True, ppdu=True, phase=0x2345, slope=77))
    elapsed = time.time() - start
    print(f"    {N_TONE:,}-tone {N_RX}x{N_STREAM} QPSK symbol: {elapsed:.2f} s")
    assert elapsed < 30.0
    decided = (out.llr[:, :, :2] < 0).astype(int)
    points, labels = float_ref.stream_points(1)
    sent = np.array([[np.flatnonzero(np.isclose(points, v))[0] for v in row] for row in x])
    assert (decided != labels[sent]).mean() < 1e-3


def main():
    passed, failed = 0, 0
    only = [name for name in sys.argv[1:] if not name.startswith("-")]
    skipped = [name[1:] for name in sys.argv[1:] if name.startswith("-")]
    for function in TESTS:
        if (only and function.__name__ not in only) or function.__name__ in skipped:
            continue
        start = time.time()
        try:
            function()
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__} ({time.time() - start:.1f} s)")
            print("    " + traceback.format_exc().strip().replace("\n", "\n    "))
        else:
            passed += 1
            print(f"pass {function.__name__} ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
