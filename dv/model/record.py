import numpy as np

from dv.model.pkg import N_OFFDIAG, N_RX, N_STREAM, NV_W, Q_W, R_W, RECIP_EXP_W, RECIP_MANT_W, to_signed

PERM_W = 2


def offdiag_index(row, col):
    return row * N_STREAM - (row * (row + 1)) // 2 + (col - row - 1)


class Records:
    """Channel records of a set of tones, one row per tone."""

    FIELDS = ("r_diag", "r_off", "qh", "perm", "inv_noise", "noise_var")

    def __init__(self, r_diag, r_off, qh, perm, inv_noise, noise_var=None):
        self.r_diag = np.asarray(r_diag, dtype=np.int64).reshape(-1, N_STREAM)
        count = self.r_diag.shape[0]
        self.r_off = np.asarray(r_off, dtype=np.int64).reshape(count, N_OFFDIAG, 2)
        self.qh = np.asarray(qh, dtype=np.int64).reshape(count, N_STREAM, N_RX, 2)
        self.perm = np.asarray(perm, dtype=np.int64).reshape(count, N_STREAM)
        self.inv_noise = np.asarray(inv_noise, dtype=np.int64).reshape(count, 2)
        # nv_eff = max(nv, 1) as the qr writes it
        noise_var = np.ones(count) if noise_var is None else noise_var
        self.noise_var = np.asarray(noise_var, dtype=np.int64).reshape(count)

    def __len__(self):
        return self.r_diag.shape[0]

    def take(self, index):
        index = np.asarray(index)
        return Records(*(getattr(self, name)[index] for name in self.FIELDS))

    @staticmethod
    def concat(parts):
        return Records(*(np.concatenate([getattr(p, name) for p in parts]) for name in Records.FIELDS))

    @staticmethod
    def empty(count):
        return Records(
            np.zeros((count, N_STREAM)),
            np.zeros((count, N_OFFDIAG, 2)),
            np.zeros((count, N_STREAM, N_RX, 2)),
            np.tile(np.arange(N_STREAM), (count, 1)),
            np.zeros((count, 2)),
            np.zeros(count),
        )

    def equal(self, other):
        return all(np.array_equal(getattr(self, n), getattr(other, n)) for n in self.FIELDS)

    def mismatches(self, other):
        bad = np.zeros(len(self), dtype=bool)
        for name in self.FIELDS:
            diff = getattr(self, name) != getattr(other, name)
            bad |= diff.reshape(len(self), -1).any(axis=1)
        return np.flatnonzero(bad)

    def pack(self, tone):
        # record_t, r_diag[0] at the lsb and noise_var at the msb
        fields = []
        for i in range(N_STREAM):
            fields.append((int(self.r_diag[tone, i]), R_W))
        for k in range(N_OFFDIAG):
            fields.append((int(self.r_off[tone, k, 0]), R_W))
            fields.append((int(self.r_off[tone, k, 1]), R_W))
        for i in range(N_STREAM):
            for k in range(N_RX):
                fields.append((int(self.qh[tone, i, k, 0]), Q_W))
                fields.append((int(self.qh[tone, i, k, 1]), Q_W))
        for i in range(N_STREAM):
            fields.append((int(self.perm[tone, i]), PERM_W))
        fields.append((int(self.inv_noise[tone, 0]), RECIP_MANT_W))
        fields.append((int(self.inv_noise[tone, 1]), RECIP_EXP_W))
        fields.append((int(self.noise_var[tone]), NV_W))
        value, position = 0, 0
        for field, width in fields:
            value |= (field & ((1 << width) - 1)) << position
            position += width
        return value

    @staticmethod
    def unpack(values):
        count = len(values)
        out = Records.empty(count)
        for tone, value in enumerate(values):
            value = int(value)
            position = 0

            def take(width, signed):
                nonlocal position
                field = (value >> position) & ((1 << width) - 1)
                position += width
                return to_signed(field, width) if signed else field

            for i in range(N_STREAM):
                out.r_diag[tone, i] = take(R_W, False)
            for k in range(N_OFFDIAG):
                out.r_off[tone, k, 0] = take(R_W, True)
                out.r_off[tone, k, 1] = take(R_W, True)
            for i in range(N_STREAM):
                for k in range(N_RX):
                    out.qh[tone, i, k, 0] = take(Q_W, True)
                    out.qh[tone, i, k, 1] = take(Q_W, True)
            for i in range(N_STREAM):
                out.perm[tone, i] = take(PERM_W, False)
            out.inv_noise[tone, 0] = take(RECIP_MANT_W, False)
            out.inv_noise[tone, 1] = take(RECIP_EXP_W, False)
            out.noise_var[tone] = take(NV_W, False)
        return out


REC_W = N_STREAM * R_W + N_OFFDIAG * 2 * R_W + N_STREAM * N_RX * 2 * Q_W + N_STREAM * PERM_W + RECIP_MANT_W + RECIP_EXP_W + NV_W
