import math
import os
import re
from pathlib import Path

import numpy as np

# build sizes as in the RTL: the reduced set where HSD_REDUCED_BUILD is set, else the 8-chain build where
# HSD_RX8_BUILD is set, else the 4-chain build
REDUCED_BUILD = os.environ.get("HSD_REDUCED_BUILD", "") not in ("", "0")
RX8_BUILD = not REDUCED_BUILD and os.environ.get("HSD_RX8_BUILD", "") not in ("", "0")
if REDUCED_BUILD:
    N_RX = 2
    N_STREAM = 2
    K_BEST = 4
    N_TONE = 256
    PAM_MAX = 4
elif RX8_BUILD:
    N_RX = 8
    N_STREAM = 4
    K_BEST = 16
    N_TONE = 4096
    PAM_MAX = 64
else:
    N_RX = 4
    N_STREAM = 4
    K_BEST = 16
    N_TONE = 4096
    PAM_MAX = 64
TONE_W = (N_TONE - 1).bit_length()
BITS_AXIS_MAX = (PAM_MAX - 1).bit_length()
N_LEVEL = 2 * N_STREAM
N_OFFDIAG = N_STREAM * (N_STREAM - 1) // 2

# port formats
SAMPLE_W = 12
NV_W = 16
LLR_W = 8
LLR_MAX = 127
CH_TDATA_W = N_RX * N_STREAM * 2 * SAMPLE_W + NV_W
DATA_TDATA_W = N_RX * 2 * SAMPLE_W
SYMCNT_W = 16
PPDU_NUM_W = 4
PHASE_W = 16
SLOPE_W = 16
DU_SKIP = 0
DU_START = 1
DU_MARK = 2
DU_PPDU = 3
DU_PHASE = 4
DU_SLOPE = DU_PHASE + PHASE_W
DU_SYMBOL = DU_SLOPE + SLOPE_W
DU_PPDU_NUM = DU_SYMBOL + SYMCNT_W
DATA_TUSER_W = DU_PPDU_NUM + PPDU_NUM_W
LANE_LLR = 2 * BITS_AXIS_MAX
LLR_TDATA_W = N_STREAM * LANE_LLR * LLR_W
LLR_TKEEP_W = LLR_TDATA_W // 8

USER_W = 8

# a priori port, the llr layout with the tag of its data beat in tuser
AP_TDATA_W = LLR_TDATA_W
AP_TKEEP_W = LLR_TKEEP_W
AU_TONE = 0
AU_SYMBOL = AU_TONE + TONE_W
AU_PPDU = AU_SYMBOL + SYMCNT_W
AP_TUSER_W = AU_PPDU + PPDU_NUM_W
AP_SLOTS = 512
AP_SLOT_W = (AP_SLOTS - 1).bit_length()
RU_ENTRIES = 256

# channel store floorplan, macros of one bank
STORE_MACRO_BUDGET = 69 if N_RX > 4 else 42

# chain-count code in the LATENCY register
CHAINS_CODE = {8: 1, 2: 2}.get(N_RX, 0)

# llr tuser fields
LU_TONE = 0
LU_SYMBOL = LU_TONE + TONE_W
LU_USER = LU_SYMBOL + SYMCNT_W
LU_LANE_VALID = LU_USER + N_STREAM * USER_W
LU_RU_IDX = LU_LANE_VALID + N_STREAM
LU_PPDU = LU_RU_IDX + (RU_ENTRIES - 1).bit_length()
LU_NO_CHANNEL = LU_PPDU + 1
LLR_TUSER_W = LU_NO_CHANNEL + 1

# record formats, r one bit wider at eight chains
R_W = 17 if N_RX > 4 else 16
R_FRAC = 2
Q_W = 16
Q_FRAC = 14
RECIP_MANT_W = 12
RECIP_EXP_W = 4

# detection fixed point
D_FRAC = 8
PD_FRAC = 2 * D_FRAC
Z_W = 24
REFF_W = 24
B_W = 26
PD_W = 40
A_LIMIT = 1 << (PD_W // 2)
PD_SAT = (1 << PD_W) - 1
PM_W = 50
PM_SAT = (1 << PM_W) - 1
SYM_W = 7
KMOD_FRAC = 17
IKMOD_FRAC = 10
INVR_EXP_W = 5
LLR_SCALE_MANT_W = 16
LLR_SCALE_EXP_W = 6
LLR_SCALE_BIAS = 20
GAIN_W = 16
CLIP_W = 7
DEADLINE_W = 16

# a priori gain q3.12, product gain * nv_eff, bit weight q * product * 256
GAIN_A_W = 15
GAIN_A_FRAC = 12
AP_PRODUCT_W = GAIN_A_W + NV_W
AP_MAG_MAX = 127
WEIGHT_SHIFT = 8
WEIGHT_W = 7 + AP_PRODUCT_W + WEIGHT_SHIFT
APEN_W = WEIGHT_W + 3

# pipeline depths
INGRESS_DEPTH = 5
ROTATE_DEPTH = 16
ENUM_DEPTH = 19
KBEST_DEPTH = 21
LLR_DEPTH = 18
EGRESS_DEPTH = 2
LATENCY = INGRESS_DEPTH + ROTATE_DEPTH + N_LEVEL * (ENUM_DEPTH + KBEST_DEPTH) + LLR_DEPTH + EGRESS_DEPTH

# constellations
MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256, MOD_QAM1K, MOD_QAM4K, MOD_RSVD = range(8)
MOD_NAMES = ["bpsk", "qpsk", "qam16", "qam64", "qam256", "qam1k", "qam4k", "rsvd"]


def bits_per_axis(modulation, imag_axis):
    if modulation == MOD_BPSK:
        return 0 if imag_axis else 1
    return min(modulation, MOD_QAM4K)


def pam_size(modulation):
    return 1 << bits_per_axis(modulation, False)


def symbol_energy(modulation):
    if modulation == MOD_BPSK:
        return 1.0
    pam = pam_size(modulation)
    return 2.0 * (pam * pam - 1) / 3.0


# tables computed from their definitions, checked against the package by the self-test
KMOD_TABLE = [int(round(2**KMOD_FRAC / math.sqrt(symbol_energy(m)))) for m in range(8)]
IKMOD_TABLE = [int(round(2**IKMOD_FRAC * math.sqrt(symbol_energy(m)))) for m in range(8)]
GRAY_TABLE = [i ^ (i >> 1) for i in range(64)]
BITS_RE = np.array([bits_per_axis(m, False) for m in range(8)], dtype=np.int64)
BITS_IM = np.array([bits_per_axis(m, True) for m in range(8)], dtype=np.int64)
KMOD_NP = np.array(KMOD_TABLE, dtype=np.int64)
IKMOD_NP = np.array(IKMOD_TABLE, dtype=np.int64)
GRAY_NP = np.array(GRAY_TABLE, dtype=np.int64)


def _round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


# derotation table, round half away from zero
ROT_COS = np.array([_round_away(16384 * math.cos(2 * math.pi * a / 4096)) for a in range(4096)], dtype=np.int64)
ROT_SIN = np.array([_round_away(16384 * math.sin(2 * math.pi * a / 4096)) for a in range(4096)], dtype=np.int64)


# scalar helpers on python ints
def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def sat(x, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(x, low), high)


def usat(x, width):
    return min(max(x, 0), (1 << width) - 1)


def bl(x):
    return int(x).bit_length()


def to_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


# vector helpers on int64 arrays
def vrnd(x, s):
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    half = np.left_shift(np.int64(1), np.maximum(s - 1, 0))
    return np.where(s > 0, (x + half) >> s, x)


def vsat(x, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    x = np.asarray(x, dtype=np.int64)
    clipped = np.clip(x, low, high)
    return clipped, clipped != x


def vusat(x, width):
    return np.clip(np.asarray(x, dtype=np.int64), 0, (1 << width) - 1)


def vbl(x):
    # exact for values below 2^53
    x = np.asarray(x, dtype=np.int64)
    return np.frexp(x.astype(np.float64))[1].astype(np.int64)


# package cross-check
def repo_root():
    return Path(__file__).resolve().parents[2]


def read_package(path=None):
    path = Path(path) if path else repo_root() / "rtl" / "hsd_pkg.sv"
    text = _select_build(path.read_text())
    params = {}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        params[name] = expr.strip()
    tables = {}
    for name, body in re.findall(r"localparam\s+logic\s*\[[^\]]*\]\s*(\w+)\s*\[[^\]]*\]\s*=\s*'\{([^}]*)\}", text):
        tables[name] = [int(v) for v in re.findall(r"\d+'d(\d+)", body)]
    return params, tables


def _select_build(text):
    # keep the branch of the build-size ifdef that the RTL compiles
    pattern = re.compile(r"`ifdef\s+HSD_REDUCED_BUILD\b(.*?)`elsif\s+HSD_RX8_BUILD\b(.*?)`else\b(.*?)`endif", re.S)
    return pattern.sub(lambda m: m.group(1) if REDUCED_BUILD else m.group(2) if RX8_BUILD else m.group(3), text)


def eval_package_int(params, name, _depth=0):
    expr = params[name]
    expr = re.sub(r"\$clog2\(([^)]*)\)", r"__clog2(\1)", expr)
    # one conditional of the form a ? b : c
    expr = re.sub(r"^(.+?)\?(.+?):(.+)$", r"((\2) if (\1) else (\3))", expr)
    names = set(re.findall(r"[A-Za-z_]\w*", expr)) - {"__clog2", "if", "else"}
    env = {"__clog2": lambda v: max(int(v) - 1, 0).bit_length()}
    for other in names:
        env[other] = eval_package_int(params, other, _depth + 1)
    return int(eval(expr.replace("/", "//"), {"__builtins__": {}}, env))
