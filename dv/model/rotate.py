import numpy as np

from dv.model.pkg import (
    KMOD_NP,
    N_STREAM,
    N_TONE,
    REFF_W,
    ROT_COS,
    ROT_SIN,
    Z_W,
    vbl,
    vrnd,
    vsat,
)
from dv.model.qr import vrsqrt
from dv.model.record import offdiag_index


def rotation_index(phase, slope, tone):
    phase = np.asarray(phase, dtype=np.int64)
    slope = np.asarray(slope, dtype=np.int64)
    tone = np.asarray(tone, dtype=np.int64)
    accumulator = (phase * 256 + slope * (tone - N_TONE // 2)) % (1 << 24)
    return accumulator >> 12


def derotate(y, phase, slope, tone):
    """y: (T, N_RX, 2) samples in LSB. Returns y' in LSB/16 and a saturation flag per tone."""
    y = np.asarray(y, dtype=np.int64)
    angle = rotation_index(phase, slope, tone)
    c = ROT_COS[angle][:, None]
    s = ROT_SIN[angle][:, None]
    y_re, y_im = y[..., 0], y[..., 1]
    out_re, sat_re = vsat(vrnd(y_re * c + y_im * s, 10), 18)
    out_im, sat_im = vsat(vrnd(y_im * c - y_re * s, 10), 18)
    flag = (sat_re | sat_im).any(axis=1)
    return np.stack([out_re, out_im], axis=-1), flag


def compute_z(qh, y_rot):
    """qh: (T, N_STREAM, N_RX, 2) Q1.14, y_rot: (T, N_RX, 2) in LSB/16. Returns z (T, N_STREAM, 2) in LSB/256 and a flag."""
    q_re, q_im = qh[..., 0], qh[..., 1]
    y_re, y_im = y_rot[:, None, :, 0], y_rot[:, None, :, 1]
    acc_re = (q_re * y_re - q_im * y_im).sum(axis=2)
    acc_im = (q_re * y_im + q_im * y_re).sum(axis=2)
    z_re, sat_re = vsat(vrnd(acc_re, 10), Z_W)
    z_im, sat_im = vsat(vrnd(acc_im, 10), Z_W)
    flag = (sat_re | sat_im).any(axis=1)
    return np.stack([z_re, z_im], axis=-1), flag


def column_modulation(records, modulation):
    """Constellation code of each sorted column: modulation (T, 4) is per original stream."""
    return np.take_along_axis(np.asarray(modulation, dtype=np.int64), records.perm, axis=1)


def scale_r(records, modulation):
    """Reff in LSB/256: diagonal (T, 4) and off-diagonal (T, 6, 2), row-major over i < j."""
    kmod = KMOD_NP[column_modulation(records, modulation)]
    r_diag = vrnd(records.r_diag * kmod, 11)
    r_off = np.zeros_like(records.r_off)
    for i in range(N_STREAM):
        for j in range(i + 1, N_STREAM):
            k = offdiag_index(i, j)
            r_off[:, k, :] = vrnd(records.r_off[:, k, :] * kmod[:, j : j + 1], 11)
    return r_diag, r_off


def inv_r_eff(r_diag):
    """Reciprocal of the rounded scaled diagonal (T, 4): mantissa and exponent, value m * 2^-(e + 12) per LSB/256.
    A zero diagonal (a tone without a channel) gives mantissa 0 and exponent 31."""
    r_diag = np.asarray(r_diag, dtype=np.int64)
    y, _, t = vrsqrt(r_diag * r_diag, 2 * REFF_W)
    zero = r_diag == 0
    return np.where(zero, 0, y >> 6), np.where(zero, 31, 23 - t)


def llr_scale(gain, inv_noise):
    """Gain Q8.8 (T,) and inv_noise (T, 2). Returns mantissa and exponent (T,)."""
    gain = np.asarray(gain, dtype=np.int64)
    p = gain * inv_noise[:, 0]
    b = vbl(p)
    shift = np.maximum(b - 16, 0)
    mantissa = p >> shift
    exponent = inv_noise[:, 1] + 20 - shift
    exponent = np.where(p == 0, 0, exponent)
    return mantissa, exponent
