import numpy as np

from dv.model import float_ref
from dv.model import qr as qr_unit
from dv.model import hsd_model as hm
from dv.model.pkg import LANE_LLR, LATENCY, N_RX, N_STREAM, N_TONE, REDUCED_BUILD, ROT_COS, ROT_SIN
from dv.model.rotate import rotation_index
from dv.model.vectors import SETTLE_CYCLES, Scenario

# tone positions of the shipped scenarios, scaled to the build's symbol
def tones_of(shipped):
    return shipped * N_TONE // 4096


SKIPPED = np.zeros(N_TONE, dtype=bool)
SKIPPED[:6] = True
SKIPPED[-5:] = True
SKIPPED[N_TONE // 2 - 1 : N_TONE // 2 + 2] = True
SKIPPED[np.arange(100, N_TONE, 256)] = True

# tone 0 carries LLRs, so output-side events can land on a PPDU-start tone
PPDU_BOUNDARY_SKIP = SKIPPED.copy()
PPDU_BOUNDARY_SKIP[0] = False


# stimulus helpers
def to_ints(values):
    out = np.stack([np.round(values.real), np.round(values.imag)], axis=-1)
    return np.clip(out, -2048, 2047).astype(np.int64)


def rayleigh(rng, scale, tones=N_TONE):
    shape = (tones, N_RX, N_STREAM)
    h = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale / np.sqrt(2)
    return to_ints(h)


def complex_of(ints):
    return ints[..., 0] + 1j * ints[..., 1]


def transmit(rng, modulation, streams, tones=N_TONE):
    """Normalized transmit vectors (T, N_STREAM), zero on streams a tone does not use, and their label bits
    (T, N_STREAM, LANE_LLR)."""
    modulation = np.broadcast_to(np.asarray(modulation), (tones, N_STREAM))
    streams = np.broadcast_to(np.asarray(streams), (tones,))
    x = np.zeros((tones, N_STREAM), dtype=complex)
    bits = np.zeros((tones, N_STREAM, LANE_LLR), dtype=np.int64)
    for code in np.unique(modulation):
        points, labels = float_ref.stream_points(int(code))
        index = rng.integers(0, len(points), size=(tones, N_STREAM))
        here = modulation == code
        x = np.where(here, points[index], x)
        bits[..., : labels.shape[1]] = np.where(here[..., None], labels[index], bits[..., : labels.shape[1]])
    used = np.arange(N_STREAM)[None, :] < streams[:, None]
    return np.where(used, x, 0), np.where(used[..., None], bits, 0)


def random_symbols(rng, modulation, streams, tones=N_TONE):
    return transmit(rng, modulation, streams, tones)[0]


def received(rng, h, x, noise_std=0.0, phase=0, slope=0):
    """y = (H x + n) rotated forward, so the detector's derotation undoes the rotation."""
    hc = complex_of(h)
    y = np.einsum("trc,tc->tr", hc, x)
    if noise_std:
        y = y + (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * noise_std / np.sqrt(2)
    angle = rotation_index(phase, slope, np.arange(h.shape[0]))
    rotation = (ROT_COS[angle] + 1j * ROT_SIN[angle]) / 16384
    return to_ints(y * rotation[:, None])


def tone_config(scenario, ppdu_start=False, tones=N_TONE):
    """Per-tone modulation and stream count of the RU copy that the next symbol will use."""
    model = scenario.model
    modulation = np.zeros((tones, N_STREAM), dtype=np.int64)
    streams = np.ones(tones, dtype=np.int64)
    pointer = 0
    copy = 1 - model.active_ru if model.commit_pending and ppdu_start else model.active_ru
    saved = model.active_ru
    model.active_ru = copy
    for tone in range(tones):
        entry = model._ru_entry(pointer)
        if not entry["last"] and pointer != hm.RU_ENTRIES - 1:
            following = model._ru_entry(pointer + 1)
            if tone >= following["first_tone"]:
                pointer += 1
                entry = following
        modulation[tone] = entry["modulation"]
        streams[tone] = entry["streams"] if entry["active"] else 0
    model.active_ru = saved
    return modulation, streams


def register_checks(scenario):
    for address in (hm.A_CTRL, hm.A_STATUS, hm.A_IRQ_STATUS):
        scenario.read(address)
    for k in range(hm.N_COUNTERS):
        scenario.read(hm.A_COUNT + 4 * k)
        scenario.read(hm.A_LAST_COUNT + 4 * k)
    scenario.check_irq()


def clean_channel(rng, gain=1100.0, tones=N_TONE):
    """One coefficient per row with a random phase, the rows shared evenly among the columns, so noise-free
    decoding is exact at every size."""
    h = np.zeros((tones, N_RX, N_STREAM), dtype=complex)
    order = np.argsort(rng.random((tones, N_RX)), axis=1) % N_STREAM
    phase = np.exp(2j * np.pi * rng.random((tones, N_RX)))
    h[np.arange(tones)[:, None], np.arange(N_RX)[None, :], order] = gain * phase
    return to_ints(h)


def unitary_channel(rng, low, high, tones=N_TONE):
    """A scaled random unitary matrix per tone: every stream mixed into every chain, condition number 1."""
    draws = rng.standard_normal((tones, N_RX, N_STREAM)) + 1j * rng.standard_normal((tones, N_RX, N_STREAM))
    q, _ = np.linalg.qr(draws)
    return to_ints(q * rng.uniform(low, high, size=(tones, 1, 1)))


def new_scenario(name, entries, gain=None, apriori=None, ap_wait=0, arm=None):
    """apriori: the gain_A code with which the commit sets AP_ENABLE, and AP_WAIT ap_wait. arm: end the a
    priori port's flush after the commit, before any a priori beat is given (by default with apriori)."""
    scenario = Scenario(name)
    scenario.write(hm.A_IRQ_ENABLE, 0x1F if apriori is None and not arm else hm.IRQ_BITS)
    if gain is not None:
        scenario.write(hm.A_GAIN, gain)
    if apriori is not None:
        set_apriori(scenario, True, apriori, wait=ap_wait)
    scenario.write_ru(entries)
    scenario.commit()
    if arm or arm is None and apriori is not None:
        scenario.arm()
    return scenario


def send_symbol(scenario, rng, h, noise=0.0, skip=SKIPPED, mark=False, ppdu=False, phase=0, slope=0, known=True,
                beside=None):
    """beside: channel beats written alongside the symbol, whose first beat meets the symbol's first beat."""
    modulation, streams = tone_config(scenario, mark and ppdu)
    x, bits = transmit(rng, modulation, streams)
    y = received(rng, h, x, noise, phase, slope)
    if beside is not None:
        scenario.sync(2)
    beats = hm.DataBeats.symbol(y, skip, mark=mark, ppdu=ppdu, phase=phase, slope=slope)
    out = scenario.data(beats, bits if known else None)
    if beside is not None:
        scenario.channel(beside)
    return out


def ppdu(scenario, rng, h, nv, symbols, noise, phases=None, first_mark=True):
    scenario.channel(hm.ChannelBeats.channel_set(h, nv))
    for number in range(symbols):
        phase, slope = phases[number] if phases else (0, 0)
        send_symbol(scenario, rng, h, noise, mark=number == 0 and first_mark, ppdu=number == 0, phase=phase, slope=slope)


def all_streams(code, users=(1, 2, 3, 4)):
    return [hm.ru_entry(0, True, True, N_STREAM, users[:N_STREAM], (code,) * N_STREAM)]


# scenarios of the test plan
def qpsk_ppdu(seed, name="qpsk_ppdu"):
    rng = np.random.default_rng(seed)
    scenario = Scenario(name)
    for address in (hm.A_ID, hm.A_LATENCY, hm.A_STATUS, hm.A_GAIN, hm.A_CLIP, hm.A_DEADLINE):
        scenario.read(address)
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.write(hm.A_GAIN, 0x0005)
    scenario.write_ru(all_streams(hm.MOD_QPSK))
    scenario.commit()
    phases = [(0, 0), (int(rng.integers(0, 65536)), int(rng.integers(-300, 300)))]
    ppdu(scenario, rng, rayleigh(rng, 300.0), 16, 2, 16.0, phases)
    scenario.drain()
    register_checks(scenario)
    return scenario


def qam_pair(name, seed, code, noisy_scale, noisy_nv, gains):
    rng = np.random.default_rng(seed)
    scenario = new_scenario(name, all_streams(code), gains[0])
    clean, noisy = clean_channel(rng), rayleigh(rng, noisy_scale)
    scenario.channel(hm.ChannelBeats.channel_set(clean, 1))
    send_symbol(scenario, rng, clean, mark=True, ppdu=True, phase=0x2000, slope=40,
                beside=hm.ChannelBeats.channel_set(noisy, noisy_nv))
    scenario.write(hm.A_GAIN, gains[1])
    scenario.write_ru(all_streams(code))
    scenario.commit()
    send_symbol(scenario, rng, noisy, 4.0 * np.sqrt(noisy_nv), mark=True, ppdu=True, phase=0x9000, slope=-25)
    scenario.drain()
    register_checks(scenario)
    return scenario


def qam16(seed):
    return qam_pair("qam16", seed, hm.MOD_QAM16, 300.0, 40, (0x0001, 0x0040))


def qam64(seed):
    return qam_pair("qam64", seed, hm.MOD_QAM64, 350.0, 8, (0x0001, 0x0020))


def qam4096(seed, code=hm.MOD_QAM4K, name="qam4096"):
    rng = np.random.default_rng(seed)
    scenario = new_scenario(name, all_streams(code), 0x0020)
    ppdu(scenario, rng, clean_channel(rng), 0, 2, 0.0, [(0, 0), (0x1000, 3)])
    scenario.drain()
    register_checks(scenario)
    return scenario


def ru_switch(seed):
    rng = np.random.default_rng(seed)
    entries = [
        hm.ru_entry(0, True, False, 4, (1, 2, 3, 4), (2, 2, 2, 2)),
        hm.ru_entry(1000, True, False, 1, (9, 0, 0, 0), (1, 0, 0, 0)),
        hm.ru_entry(1001, True, False, 4, (5, 6, 7, 8), (1, 1, 1, 1)),
        hm.ru_entry(1002, True, False, 1, (10, 0, 0, 0), (0, 0, 0, 0)),
        hm.ru_entry(1003, False, False, 4, (11, 12, 13, 14), (2, 2, 2, 2)),
        hm.ru_entry(1004, True, False, 4, (15, 16, 17, 18), (0, 1, 2, 3)),
        hm.ru_entry(1500, True, False, 1, (19, 0, 0, 0), (3, 0, 0, 0)),
        hm.ru_entry(1501, True, False, 4, (20, 21, 22, 23), (2, 2, 2, 2)),
        hm.ru_entry(2000, True, False, 2, (24, 25, 0, 0), (4, 4, 0, 0)),
        hm.ru_entry(2001, True, False, 3, (26, 27, 28, 0), (5, 6, 7, 0)),
        hm.ru_entry(3000, True, True, 1, (29, 0, 0, 0), (6, 0, 0, 0)),
    ]
    scenario = new_scenario("ru_switch", entries, gain=0x0008)
    ppdu(scenario, rng, rayleigh(rng, 350.0), 4, 1, 8.0)
    scenario.drain()
    register_checks(scenario)
    return scenario


def far_point(seed):
    rng = np.random.default_rng(seed)
    entries = [hm.ru_entry(512 * code, True, code == 7, 4, (code,) * 4, (code,) * 4) for code in range(8)]
    scenario = new_scenario("far_point", entries, 0x0040)
    h = rayleigh(rng, 200.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, 2))

    # full-scale samples, then points six times outside the constellation
    signs = rng.choice([-1, 1], size=(N_TONE, N_RX, 2))
    y = np.where(signs > 0, 2047, -2048)
    scenario.data(hm.DataBeats.symbol(y, False, mark=True, ppdu=True))
    modulation, streams = tone_config(scenario)
    x, _ = transmit(rng, modulation, streams)
    scenario.data(hm.DataBeats.symbol(received(rng, h, x * 6.0, 4.0), False))
    scenario.drain()
    register_checks(scenario)
    return scenario


def identical_columns(seed):
    rng = np.random.default_rng(seed)
    entries = [
        hm.ru_entry(0, True, False, 4, (1, 2, 3, 4), (1, 1, 1, 1)),
        hm.ru_entry(2048, True, True, 4, (1, 2, 3, 4), (2, 2, 2, 2)),
    ]
    scenario = new_scenario("identical_columns", entries, 0x0001)
    h = rayleigh(rng, 350.0)
    h[:, :, 1] = h[:, :, 0]
    h[::7, :, 3] = h[::7, :, 2]
    h[::11, :, 2] = 0
    ppdu(scenario, rng, h, 4, 1, 8.0)
    scenario.drain()
    register_checks(scenario)
    return scenario


def full_scale_channel(rng, tones=N_TONE):
    """Two equal columns with every coefficient at -2048 - 2048j, the others at random full-scale corners.
    The pair moves from tone to tone, so that each sorted position sees it."""
    h = np.where(rng.random((tones, N_RX, N_STREAM, 2)) < 0.5, -2048, 2047)
    pairs = [(0, 1), (2, 3), (1, 3), (0, 2)] if N_STREAM == 4 else [(0, 1)]
    for tone in range(tones):
        first, second = pairs[tone % len(pairs)]
        h[tone, :, first] = h[tone, :, second] = -2048
    return h


def full_scale_columns(seed):
    rng = np.random.default_rng(seed)
    entries = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (1, 1, 1, 1)),
        hm.ru_entry(tones_of(2048), True, True, N_STREAM, (1, 2, 3, 4), (2, 2, 2, 2)),
    ]

    # gain 0 leaves LLR magnitudes of 1 and the clip value, because any other gain saturates the LLRs of
    # a full-scale channel at the smallest noise code
    scenario = new_scenario("full_scale_columns", entries, 0x0000)

    # at the largest noise code a gain of 1 now saturates LLRs, since the 50-bit metric no longer clamps the
    # distances that release 1.1 saturated, so the second pass runs at 1/8 (1/4 still saturates at 8 chains)
    for nv, gain in ((0, 0x0000), (0xFFFF, 0x0020)):
        if gain:
            scenario.write(hm.A_GAIN, gain)
            scenario.write_ru(entries)
            scenario.commit()
        h = full_scale_channel(rng)
        scenario.channel(hm.ChannelBeats.channel_set(h, nv))
        full_scale = np.where(rng.random((N_TONE, N_RX, 2)) < 0.5, -2048, 2047)
        scenario.data(hm.DataBeats.symbol(full_scale, SKIPPED, mark=True, ppdu=True))
        scenario.data(hm.DataBeats.symbol(rng.integers(-2048, 2048, size=(N_TONE, N_RX, 2)), SKIPPED))
        scenario.read(hm.A_IRQ_STATUS)
        scenario.read(hm.A_COUNT + 4 * hm.C_SATURATIONS)
    scenario.drain()
    register_checks(scenario)
    model = scenario.model
    if model.irq_status >> hm.IRQ_SATURATION & 1 or model.counters[hm.C_SATURATIONS] or model.last_counters[hm.C_SATURATIONS]:
        raise hm.ModelError("full_scale_columns: the model saturates, so the scenario no longer shows an empty overflow flag")
    return scenario


def min_noise(seed):
    rng = np.random.default_rng(seed)
    entries = [
        hm.ru_entry(0, True, False, 4, (1, 2, 3, 4), (2, 2, 2, 2)),
        hm.ru_entry(1024, True, False, 4, (1, 2, 3, 4), (4, 4, 4, 4)),
        hm.ru_entry(2048, True, False, 4, (1, 2, 3, 4), (6, 6, 6, 6)),
        hm.ru_entry(3072, True, True, 2, (1, 2, 0, 0), (1, 0, 0, 0)),
    ]
    scenario = new_scenario("min_noise", entries, 0x0001)
    codes = (0, 1, 0xFFFF)
    channels = [rayleigh(rng, 500.0) for _ in codes]
    for h in channels[:2]:
        h[::5, :, 2] = 0
    scenario.channel(hm.ChannelBeats.channel_set(channels[0], codes[0]))

    # each later set is written alongside the symbol before it
    for number, (h, nv) in enumerate(zip(channels, codes)):
        if number == 2:
            scenario.write(hm.A_GAIN, 0x0800)
            scenario.write_ru(entries)
            scenario.commit()
        beside = hm.ChannelBeats.channel_set(channels[number + 1], codes[number + 1]) if number < 2 else None
        send_symbol(scenario, rng, h, 0.0 if nv < 2 else 1024.0, mark=True, ppdu=number != 1, beside=beside)
    scenario.drain()
    register_checks(scenario)
    return scenario


def gain_change(seed):
    rng = np.random.default_rng(seed)
    table = all_streams(hm.MOD_QAM16)
    scenario = new_scenario("gain_change", table, 0x0080)
    h = rayleigh(rng, 300.0)
    ppdu(scenario, rng, h, 64, 1, 32.0)

    # new gain and clip for the next ppdu, committed mid-ppdu; a commit exchanges the RU copies too
    scenario.write(hm.A_GAIN, 0x0030)
    scenario.write(hm.A_CLIP, 0x20)
    scenario.write_ru(table)
    scenario.commit()
    scenario.read(hm.A_CTRL)
    scenario.write(hm.A_GAIN, 0x0999)
    scenario.write(hm.A_CLIP, 0x01)
    scenario.write(hm.A_DEADLINE, 0x0100)
    scenario.write(hm.A_RU_WINDOW, 0)
    scenario.read(hm.A_GAIN)
    scenario.read(hm.A_STATUS)
    send_symbol(scenario, rng, h, 32.0, ppdu=True)
    send_symbol(scenario, rng, h, 32.0, mark=True, ppdu=True)
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_GAIN)
    scenario.read(hm.A_CLIP)
    return scenario


def reset(seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario("reset")
    h = rayleigh(rng, 300.0)

    # the first marked beat meets the first channel beat right after reset: nothing to swap yet, no RU table
    x, _ = transmit(rng, hm.MOD_QPSK, N_STREAM)
    scenario.sync(2)
    scenario.data(hm.DataBeats.symbol(received(rng, h, x, 16.0), SKIPPED, mark=True, ppdu=True))
    scenario.channel(hm.ChannelBeats.channel_set(h, 16))
    scenario.drain()
    register_checks(scenario)

    # registers after the first traffic, then a table committed at the next PPDU start
    for address in (hm.A_ID, hm.A_IRQ_ENABLE, hm.A_GAIN, hm.A_CLIP, hm.A_DEADLINE):
        scenario.read(address)
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.write(hm.A_GAIN, 0x0005)
    scenario.write_ru(all_streams(hm.MOD_QPSK))
    scenario.commit()
    send_symbol(scenario, rng, h, 16.0, mark=True, ppdu=True)
    send_symbol(scenario, rng, h, 16.0, mark=True)
    scenario.drain()
    register_checks(scenario)
    return scenario


def midamble_swap_frozen(seed):
    rng = np.random.default_rng(seed)
    scenario = new_scenario("midamble_swap_frozen", all_streams(hm.MOD_QAM16), 0x0020)
    first, second = rayleigh(rng, 300.0), rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(first, 16))

    # the set is written during the symbol before its midamble
    send_symbol(scenario, rng, first, 16.0, mark=True, ppdu=True, beside=hm.ChannelBeats.channel_set(second, 16))
    send_symbol(scenario, rng, second, 16.0, mark=True)
    scenario.drain()
    register_checks(scenario)
    return scenario


def commit_midamble(seed):
    rng = np.random.default_rng(seed)
    old_table = [
        hm.ru_entry(0, True, False, 4, (1, 2, 3, 4), (1, 1, 1, 1)),
        hm.ru_entry(2048, True, True, 2, (5, 6, 0, 0), (2, 2, 0, 0)),
    ]
    new_table = [
        hm.ru_entry(0, True, False, 1, (7, 0, 0, 0), (3, 0, 0, 0)),
        hm.ru_entry(1024, False, False, 4, (0, 0, 0, 0), (1, 1, 1, 1)),
        hm.ru_entry(3000, True, True, 3, (8, 9, 10, 0), (2, 1, 0, 0)),
    ]
    scenario = new_scenario("commit_midamble", old_table, 0x0006)
    first, second = rayleigh(rng, 300.0), rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(first, 16))
    send_symbol(scenario, rng, first, 16.0, mark=True, ppdu=True, beside=hm.ChannelBeats.channel_set(second, 16))
    scenario.write(hm.A_GAIN, 0x0004)
    scenario.write_ru(new_table)
    scenario.commit()
    send_symbol(scenario, rng, second, 16.0, mark=True)
    scenario.read(hm.A_CTRL)
    send_symbol(scenario, rng, second, 16.0, mark=True, ppdu=True)
    scenario.drain()
    register_checks(scenario)
    return scenario


def registers(seed):
    scenario = Scenario("registers")
    for address in (hm.A_ID, hm.A_CTRL, hm.A_STATUS, hm.A_IRQ_STATUS, hm.A_IRQ_ENABLE, hm.A_LATENCY, hm.A_GAIN, hm.A_CLIP, hm.A_DEADLINE,
                    hm.A_APRIORI):
        scenario.read(address)
    for address in (0x018, 0x01C, 0x030, 0x034, 0x0FC, 0x128, 0x13C, 0x168, 0x7FC):
        scenario.read(address)
        scenario.write(address, 0xFFFFFFFF)
    scenario.write(hm.A_GAIN, 0x12345678, 0x1)
    scenario.read(hm.A_GAIN)
    scenario.write(hm.A_GAIN, 0xABCDEF01, 0x2)
    scenario.read(hm.A_GAIN)
    scenario.write(hm.A_CLIP, 0xFFFFFFFF)
    scenario.read(hm.A_CLIP)
    scenario.write(hm.A_DEADLINE, 0x0001FFFF)
    scenario.read(hm.A_DEADLINE)
    scenario.write(hm.A_DEADLINE, 0)
    scenario.write(hm.A_APRIORI, 0xFFFFFFFF)
    scenario.read(hm.A_APRIORI)
    scenario.write(hm.A_APRIORI, 0x12345678, 0x4)
    scenario.read(hm.A_APRIORI)
    scenario.write(hm.A_APRIORI, 0)
    scenario.write(hm.A_IRQ_ENABLE, 0xFFFFFFFF)
    scenario.read(hm.A_IRQ_ENABLE)
    scenario.write(hm.A_IRQ_ENABLE, 0x00000100, 0x2)
    scenario.read(hm.A_IRQ_ENABLE)
    scenario.write(hm.A_IRQ_STATUS, 0xFFFFFFFF)
    scenario.write(hm.A_ID, 0)
    scenario.write(hm.A_LATENCY, 0)
    scenario.read(hm.A_ID)
    scenario.read(hm.A_LATENCY)
    scenario.write(hm.A_RU_WINDOW + 8 * 5, 0x11223344, 0x7)
    scenario.write(hm.A_RU_WINDOW + 8 * 5, 0x11223344)
    scenario.write(hm.A_RU_WINDOW + 8 * 5 + 4, 0x05566778)
    scenario.read(hm.A_RU_WINDOW + 8 * 5)
    scenario.read(hm.A_RU_WINDOW + 8 * 5 + 4)
    scenario.write(hm.A_RU_WINDOW + 8 * 255 + 4, 0xFFFFFFFF)
    scenario.read(hm.A_RU_WINDOW + 8 * 255 + 4)
    scenario.write(hm.A_CTRL, 0, 0xF)
    scenario.write(hm.A_CTRL, 1, 0xE)
    scenario.read(hm.A_CTRL)
    scenario.commit()
    scenario.read(hm.A_CTRL)
    scenario.read(hm.A_STATUS)
    scenario.write(hm.A_RU_WINDOW, 0x1)
    scenario.write(hm.A_CLIP, 0x3)
    scenario.read(hm.A_CLIP)
    scenario.write(hm.A_APRIORI, 0x1)
    scenario.read(hm.A_APRIORI)
    scenario.read(hm.A_RU_WINDOW + 8 * 5)
    scenario.check_irq()
    return scenario


CUT_TONES = tones_of(700)
EARLY_TONES = tones_of(300)


def framing(seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario("framing")
    scenario.write(hm.A_IRQ_ENABLE, 0x03)
    scenario.write(hm.A_GAIN, 0x0001)
    scenario.write_ru([hm.ru_entry(0, True, True, 2, (1, 2, 0, 0), (1, 1, 0, 0))])
    scenario.commit()

    # detection before any channel set
    y = rng.integers(-500, 500, size=(N_TONE, N_RX, 2))
    scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=True, ppdu=True))
    scenario.drain()
    scenario.read(hm.A_IRQ_STATUS)
    scenario.check_irq()
    scenario.write(hm.A_IRQ_STATUS, 0x1F)

    # a short channel set is discarded, then a good one
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h[:100], 4))
    scenario.read(hm.A_STATUS)
    scenario.channel(hm.ChannelBeats.channel_set(h, 4))
    scenario.read(hm.A_STATUS)

    # stray beats, a symbol cut short by a new start, an early tlast, a missing tlast
    scenario.data(hm.DataBeats(y[:3], False, False, False, False, 0, 0, [False, True, False]))
    modulation, streams = tone_config(scenario)
    x, _ = transmit(rng, modulation, streams)
    good = received(rng, h, x, 8.0)
    cut = hm.DataBeats.symbol(good[:CUT_TONES], False, mark=True)
    cut.last[-1] = False
    scenario.data(cut)
    scenario.data(hm.DataBeats.symbol(good[:EARLY_TONES], False))
    missing = hm.DataBeats.symbol(good, SKIPPED)
    missing.last[-1] = False
    scenario.data(missing)
    scenario.data(hm.DataBeats(good[:2], False, False, False, False, 0, 0, False))
    scenario.data(hm.DataBeats.symbol(good, SKIPPED))
    scenario.drain()
    register_checks(scenario)
    return scenario


def idle_tables(seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario("idle_tables")
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.write(hm.A_GAIN, 0x0010)
    scenario.write_ru(all_streams(hm.MOD_QAM16))
    h = rayleigh(rng, 300.0)

    # no commit and no channel yet: every tone inactive, without a bank, symbol count from 0
    y = rng.integers(-400, 400, size=(N_TONE, N_RX, 2))
    scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=True))
    scenario.drain()
    register_checks(scenario)

    # a swap with the RU copy still invalid, then the commit at the PPDU start
    scenario.channel(hm.ChannelBeats.channel_set(h, 16))
    scenario.read(hm.A_STATUS)
    scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=True))
    scenario.commit()
    scenario.data(hm.DataBeats.symbol(y, SKIPPED, ppdu=True))
    send_symbol(scenario, rng, h, 16.0, mark=True, ppdu=True)
    scenario.drain()
    register_checks(scenario)
    return scenario


def noise_free_all(seed):
    rng = np.random.default_rng(seed)
    entries = [
        hm.ru_entry(0, True, False, 1, (1, 0, 0, 0), (0, 0, 0, 0)),
        hm.ru_entry(400, True, False, 2, (2, 3, 0, 0), (0, 0, 0, 0)),
        hm.ru_entry(800, True, False, 4, (4, 5, 6, 7), (0, 0, 0, 0)),
        hm.ru_entry(1100, True, False, 4, (8, 9, 10, 11), (1, 1, 1, 1)),
        hm.ru_entry(1500, True, False, 4, (12, 13, 14, 15), (2, 2, 2, 2)),
        hm.ru_entry(1900, True, False, 4, (16, 17, 18, 19), (3, 3, 3, 3)),
        hm.ru_entry(2300, True, False, 4, (20, 21, 22, 23), (4, 4, 4, 4)),
        hm.ru_entry(2700, True, False, 4, (24, 25, 26, 27), (5, 5, 5, 5)),
        hm.ru_entry(3100, True, False, 4, (28, 29, 30, 31), (6, 6, 6, 6)),
        hm.ru_entry(3500, True, False, 3, (32, 33, 34, 0), (6, 5, 1, 0)),
        hm.ru_entry(3800, True, True, 4, (35, 36, 37, 38), (0, 2, 4, 6)),
    ]
    if REDUCED_BUILD:
        entries = [
            hm.ru_entry(0, True, False, 1, (1, 0), (0, 0)),
            hm.ru_entry(40, True, False, 2, (2, 3), (0, 0)),
            hm.ru_entry(80, True, False, 2, (4, 5), (1, 1)),
            hm.ru_entry(130, True, False, 2, (6, 7), (2, 2)),
            hm.ru_entry(180, True, False, 1, (8, 0), (2, 0)),
            hm.ru_entry(220, True, True, 2, (9, 10), (0, 2)),
        ]
    scenario = new_scenario("noise_free_all", entries, 0x0010)

    # the largest 4096-QAM vector has norm 3.41, so a gain below 598 keeps every sample inside 12 bits
    h = unitary_channel(rng, 420.0, 590.0)
    ppdu(scenario, rng, h, 0, 2, 0.0, [(0, 0), (0xC123, -29)])
    scenario.drain()
    register_checks(scenario)
    return scenario


def counter_reads(scenario):
    """Every LAST_COUNT, and COUNT of the input side only, since output-side events are still leaving."""
    for k in range(hm.N_COUNTERS):
        scenario.read(hm.A_LAST_COUNT + 4 * k)
        scenario.read(hm.A_COUNT + 4 * k, 0xFFFFFFFF if k in hm.INPUT_COUNTERS else 0)
    scenario.read(hm.A_STATUS)
    scenario.read(hm.A_IRQ_STATUS, 1 << hm.IRQ_FRAMING | 1 << hm.IRQ_MISSING)


def boundary_symbol(scenario, rng, h, tones=N_TONE, last=True, **flags):
    modulation, streams = tone_config(scenario, flags.get("mark", False) and flags.get("ppdu", False))
    x, bits = transmit(rng, modulation, streams)
    beats = hm.DataBeats.symbol(received(rng, h, x, 16.0)[:tones], PPDU_BOUNDARY_SKIP[:tones], **flags)
    beats.last[-1] = last
    return beats, bits[:tones]


BOUNDARY_CUT = tones_of(3000)


def ppdu_boundary(seed):
    rng = np.random.default_rng(seed)
    first_table = [
        hm.ru_entry(0, True, False, 4, (1, 2, 3, 4), (4, 4, 4, 4)),
        hm.ru_entry(2048, True, True, 2, (5, 6, 0, 0), (3, 3, 0, 0)),
    ]
    second_table = [
        hm.ru_entry(0, True, False, 3, (7, 8, 9, 0), (5, 5, 5, 0)),
        hm.ru_entry(1500, True, True, 4, (10, 11, 12, 13), (2, 2, 2, 2)),
    ]
    if REDUCED_BUILD:
        first_table = [
            hm.ru_entry(0, True, False, 2, (1, 2), (2, 2)),
            hm.ru_entry(128, True, True, 2, (5, 6), (1, 1)),
        ]
        second_table = [
            hm.ru_entry(0, True, False, 1, (7, 0), (2, 0)),
            hm.ru_entry(94, True, True, 2, (10, 11), (2, 2)),
        ]
    # a gain of 64 saturates nearly every LLR, so the boundary tones carry saturation events
    scenario = new_scenario("ppdu_boundary", first_table, 0x4000)
    first, second = rayleigh(rng, 300.0), rayleigh(rng, 300.0)

    # first ppdu before any bank: every tone misses its channel, and the last one has no tlast
    beats, _ = boundary_symbol(scenario, rng, first, last=False, mark=True, ppdu=True)
    scenario.sync(2)
    scenario.data(beats)
    scenario.channel(hm.ChannelBeats.channel_set(first, 16))

    # second ppdu right behind it, swapping in the first set
    scenario.data(*boundary_symbol(scenario, rng, first, mark=True, ppdu=True))
    counter_reads(scenario)
    scenario.write(hm.A_GAIN, 0x2000)
    scenario.write(hm.A_CLIP, 0x30)
    scenario.write_ru(second_table)
    scenario.commit()
    scenario.read(hm.A_CTRL)
    scenario.channel(hm.ChannelBeats.channel_set(second, 16))
    scenario.data(*boundary_symbol(scenario, rng, first, BOUNDARY_CUT, last=False))

    # third ppdu starts inside the cut symbol, with a swap and the commit
    scenario.data(*boundary_symbol(scenario, rng, second, mark=True, ppdu=True))
    counter_reads(scenario)
    scenario.read(hm.A_CTRL)
    scenario.data(*boundary_symbol(scenario, rng, second, mark=True))
    scenario.drain()
    register_checks(scenario)
    return scenario


# the testbench's stretch pattern stalls each full symbol once, for 199, 200, 201, 0, 1000 and 50 cycles in
# turn, so this deadline puts the last LLR beat one cycle before, at and one cycle after it
STRETCH_MARGIN = 200
EDGE_TONES = 9


def timing_reads(scenario):
    scenario.read(hm.A_IRQ_STATUS)
    scenario.read(hm.A_COUNT + 4 * hm.C_DEADLINE)
    scenario.read(hm.A_LAST_COUNT + 4 * hm.C_DEADLINE)
    scenario.check_irq()


def short_beats(rng, h, count, last=True, **flags):
    beats = hm.DataBeats.symbol(received(rng, h[:count], random_symbols(rng, hm.MOD_QPSK, N_STREAM, count), 16.0), False, **flags)
    beats.last[-1] = last
    return beats


def deadline(seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario("deadline")
    scenario.write(hm.A_IRQ_ENABLE, hm.TIMING_FLAGS)
    scenario.write(hm.A_GAIN, 0x0005)
    # a timer starts when the first tone leaves the data slice, a cycle after its beat is accepted
    scenario.write(hm.A_DEADLINE, N_TONE - 2 + LATENCY + STRETCH_MARGIN)
    scenario.write_ru(all_streams(hm.MOD_QPSK))
    scenario.commit()
    h = rayleigh(rng, 300.0)

    # full symbols, some stretched past their deadline by output stalls
    ppdu(scenario, rng, h, 16, 6, 16.0)
    scenario.drain()
    timing_reads(scenario)
    scenario.write(hm.A_IRQ_STATUS, 1 << hm.IRQ_DEADLINE)
    timing_reads(scenario)

    # short symbols whose last LLR beat leaves one cycle before, at and one cycle after the deadline
    scenario.write(hm.A_DEADLINE, EDGE_TONES - 2 + LATENCY)
    scenario.write_ru(all_streams(hm.MOD_QPSK))
    scenario.commit()
    scenario.data(short_beats(rng, h, EDGE_TONES - 1, mark=True, ppdu=True))
    scenario.data(short_beats(rng, h, EDGE_TONES))
    scenario.data(short_beats(rng, h, EDGE_TONES + 1))
    scenario.drain()
    timing_reads(scenario)

    # one-beat symbols cut by the next start keep seven in flight, and the last beat ends two symbols
    beats = hm.DataBeats.concat([short_beats(rng, h, 1, last=False) for _ in range(6)] + [short_beats(rng, h, 1)])
    scenario.data(beats)
    scenario.data(short_beats(rng, h, 3))
    scenario.drain()
    timing_reads(scenario)
    scenario.write(hm.A_IRQ_STATUS, 0x1F)
    timing_reads(scenario)
    return scenario


def beats_of(rng, count, starts=(), marks=(), ppdus=(), lasts=(), skips=()):
    """count beats with the flags set at the listed indices."""
    def flags(indices):
        vector = np.zeros(count, dtype=bool)
        vector[list(indices)] = True
        return vector

    phase = rng.integers(0, 65536, size=count)
    slope = rng.integers(-200, 200, size=count)
    return hm.DataBeats(rng.integers(-400, 400, size=(count, N_RX, 2)), flags(skips), flags(starts), flags(marks),
                        flags(ppdus), phase, slope, flags(lasts))


def ppdu_start_beats(rng, count, last=True):
    """A PPDU start followed by count - 1 tones, with or without TLAST on the last."""
    return beats_of(rng, count, starts=[0], marks=[0], ppdus=[0], lasts=[count - 1] if last else [])


WALK_TABLES = (
    [
        hm.ru_entry(0, True, False, 1, (1, 0, 0, 0), (1, 0, 0, 0)),
        hm.ru_entry(1, True, False, 4, (2, 3, 4, 5), (2, 2, 2, 2)),
        hm.ru_entry(3, True, False, 2, (6, 7, 0, 0), (3, 0, 0, 0)),
        hm.ru_entry(6, True, True, 3, (8, 9, 10, 0), (1, 4, 0, 0)),
    ],
    [
        hm.ru_entry(0, True, False, 2, (11, 12, 0, 0), (0, 1, 0, 0)),
        hm.ru_entry(2, False, False, 4, (13, 14, 15, 16), (1, 1, 1, 1)),
        hm.ru_entry(4, True, False, 4, (17, 18, 19, 20), (5, 5, 5, 5)),
        hm.ru_entry(5, True, True, 1, (21, 0, 0, 0), (6, 0, 0, 0)),
    ],
    [
        hm.ru_entry(0, True, False, 1, (22, 0, 0, 0), (1, 0, 0, 0)),
        hm.ru_entry(0, True, False, 4, (23, 24, 25, 26), (2, 2, 2, 2)),
        hm.ru_entry(2, True, False, 3, (27, 28, 29, 0), (0, 3, 1, 0)),
        hm.ru_entry(3, True, True, 2, (30, 31, 0, 0), (4, 2, 0, 0)),
    ],
)


def walk_setup(name, seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario(name)
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.write(hm.A_GAIN, 0x0010)
    scenario.write_ru(WALK_TABLES[0])
    scenario.commit()
    scenario.channel(hm.ChannelBeats.channel_set(rayleigh(rng, 300.0), 8))
    scenario.data(ppdu_start_beats(rng, 12))
    return scenario, rng


def commit_twice(scenario, rng, start, count):
    """A commit applied at a lone PPDU start beat, then one applied at beat start of the count beats after it."""
    scenario.write_ru(WALK_TABLES[1])
    scenario.commit()
    scenario.data(ppdu_start_beats(rng, 1, last=False))
    scenario.settle(0)
    scenario.sync(2)
    scenario.commit()
    marked = [start]
    scenario.data(beats_of(rng, count, starts=marked, marks=marked, ppdus=marked, lasts=[count - 1]))
    scenario.drain()


def framing_walk(seed):
    scenario, rng = walk_setup("framing_walk", seed)

    # two PPDU starts two beats apart, each applying a commit; the second commit swaps back to the first table
    commit_twice(scenario, rng, 1, 10)
    scenario.read(hm.A_STATUS)

    # the same two cycles apart, where the first PPDU start applies a table whose entry 1 starts at tone 0 and
    # meets a second COMMIT write, refused because the first is still pending, so the second start keeps the table
    for length in (1, 2):
        scenario.write_ru(WALK_TABLES[2])
        scenario.commit()
        scenario.sync(2)
        scenario.commit()
        scenario.data(ppdu_start_beats(rng, length, last=False))
        scenario.data(ppdu_start_beats(rng, 10))
        scenario.drain()

    # entry 1 of the table starts at tone 0, and the next PPDU start follows 1, 2, 3 and 4 beats later
    scenario.write_ru(WALK_TABLES[2])
    scenario.commit()
    for spacing in (3, 1, 2, 4):
        scenario.data(ppdu_start_beats(rng, spacing, last=False))
    scenario.data(ppdu_start_beats(rng, 8))

    # the same spacings with ordinary and midamble starts, and a commit applied three beats after a PPDU start
    scenario.data(beats_of(rng, 16, starts=[0, 3, 4, 6, 9], marks=[0, 4, 9], ppdus=[0], lasts=[15]))
    commit_twice(scenario, rng, 2, 12)
    register_checks(scenario)
    return scenario


def commit_in_apply(seed):
    scenario, rng = walk_setup("commit_in_apply", seed)

    # a second COMMIT meets the PPDU start that applies the first and is refused, so the PPDU after next still
    # runs on the committed table
    scenario.write(hm.A_GAIN, 0x0030)
    scenario.write_ru(WALK_TABLES[1])
    scenario.commit()
    scenario.sync(2)
    if not scenario.write(hm.A_CTRL, 1):
        raise ValueError("the model takes a COMMIT written in the applying cycle")
    scenario.data(ppdu_start_beats(rng, 10))
    scenario.drain()
    scenario.read(hm.A_CTRL)
    scenario.read(hm.A_STATUS)
    scenario.data(ppdu_start_beats(rng, 10))
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_GAIN)
    return scenario


def random_table(rng):
    count = int(rng.integers(1, 9))
    first = np.sort(rng.integers(0, 14, size=count))
    first[0] = int(rng.integers(0, 2))
    entries = []
    for n in range(count):
        streams = int(rng.integers(1, 5))
        entries.append(hm.ru_entry(int(first[n]), bool(rng.random() < 0.85), n == count - 1, streams,
                                   tuple(int(v) for v in rng.integers(1, 256, size=4)),
                                   tuple(int(v) for v in rng.integers(0, 8, size=4))))
    return entries


def random_burst(rng, count, first_start):
    """Short symbols with random start spacing, cut by the next start or ended by TLAST, and stray beats."""
    starts, marks, ppdus, lasts = [], [], [], []
    n = 0
    while n < count:
        if n > 0 or first_start:
            starts.append(n)
            kind = rng.random()
            if kind < 0.35:
                marks.append(n)
                ppdus.append(n)
            elif kind < 0.5:
                marks.append(n)
            elif kind < 0.6:
                ppdus.append(n)
        length = int(rng.choice([1, 1, 2, 2, 3, 4, 5, 7, 10, 16]))
        end = min(n + length, count) - 1
        if rng.random() < 0.4:
            lasts.append(end)
            n = end + 1 + int(rng.choice([0, 0, 0, 1, 2]))
        else:
            n = end + 1
    skips = np.flatnonzero(rng.random(count) < 0.15)
    return beats_of(rng, count, starts, marks, ppdus, [n for n in lasts if n < count], skips)


def framing_random(seed):
    scenario, rng = walk_setup("framing_random", seed)
    scenario.write_ru(random_table(rng))
    scenario.commit()
    scenario.data(ppdu_start_beats(rng, 4))

    for step in range(80):
        if not scenario.model.commit_pending and rng.random() < 0.5:
            scenario.write_ru(random_table(rng))
        if rng.random() < 0.4:
            scenario.commit()
            if rng.random() < 0.6:
                # the first beat meets the COMMIT write, and it must not be a PPDU start, which would not apply it
                scenario.settle(0)
                scenario.sync(2)
                scenario.commit()
                scenario.data(random_burst(rng, int(rng.integers(2, 40)), False))
                continue
        scenario.data(random_burst(rng, int(rng.integers(1, 40)), True))
        if rng.random() < 0.15:
            scenario.drain()
            scenario.read(hm.A_STATUS)
    scenario.data(ppdu_start_beats(rng, 3))
    scenario.drain()
    register_checks(scenario)
    return scenario


def partial_set(h, nv, start, count, first=True, last=False):
    """Beats start to start + count - 1 of a set, with TUSER on its first beat and TLAST where asked."""
    beats = hm.ChannelBeats(h[start:start + count], nv, False, False)
    beats.first[0] = first and start == 0
    beats.last[-1] = last
    return beats


def set_train(rng, lengths, final=True):
    """Sets of the given lengths back to back, each cut by the next first beat, and a whole set at the end."""
    parts = [partial_set(rayleigh(rng, 300.0, length), 6, 0, length) for length in lengths]
    if final:
        parts.append(hm.ChannelBeats.channel_set(rayleigh(rng, 300.0), 6))
    return hm.ChannelBeats.concat(parts)


def channel_symbol(rng, h, count, last=True, **flags):
    """count tones over the channel h, noise added, TLAST on the last unless asked otherwise."""
    beats = hm.DataBeats.symbol(received(rng, h[:count], random_symbols(rng, hm.MOD_QPSK, N_STREAM, count), 12.0), False,
                                **flags)
    beats.last[-1] = last
    return beats


def ingress_setup(name, seed):
    rng = np.random.default_rng(seed)
    scenario = new_scenario(name, all_streams(hm.MOD_QPSK), 0x0008)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, 6))
    scenario.data(channel_symbol(rng, h, 24, mark=True, ppdu=True))
    return scenario, rng, h


def short_sets_wait(seed):
    scenario, rng, h = ingress_setup("short_sets_wait", seed)

    # a marked start waits for pair 0 of a set that the next first beat cuts short, while sets of 1, a few and
    # up to half the QR depth follow at full rate; it is taken with the old channel once the cut is at the head
    for first_length in (1, 5, qr_unit.SQR_DEPTH // 2):
        scenario.channel(partial_set(rayleigh(rng, 300.0, first_length), 6, 0, first_length))
        scenario.meet(2)
        scenario.model.hold_discard()
        scenario.data(channel_symbol(rng, h, 16, mark=True))
        train = set_train(rng, (1, 3, 1, 7, 50, qr_unit.SQR_DEPTH - 10))
        scenario.channel(train)
        scenario.data(channel_symbol(rng, h, 16))
        scenario.drain()
        scenario.read(hm.A_STATUS)
        h = train.h[-N_TONE:]
        scenario.data(channel_symbol(rng, h, 20, mark=True))
    scenario.drain()
    register_checks(scenario)
    return scenario


def set_cut_running(seed):
    scenario, rng, h = ingress_setup("set_cut_running", seed)

    # a symbol swaps to a set in progress and trails it, then the next first beat cuts the set short: the tone
    # taken in the cycle of the cut keeps its record, the later ones go without channel
    for gap in (0, 2):
        fresh = rayleigh(rng, 300.0)
        scenario.channel(partial_set(fresh, 6, 0, 200))
        scenario.data(channel_symbol(rng, fresh, 100, last=False, mark=True))
        following = rayleigh(rng, 300.0)
        scenario.channel(partial_set(following, 6, 0, 1), pending=gap == 0)
        if gap:
            scenario.idle(gap)
        scenario.data(hm.DataBeats.select(channel_symbol(rng, fresh, 140), slice(100, 140)))
        scenario.channel(partial_set(following, 6, 1, N_TONE - 1, last=True))
        scenario.drain()
        scenario.read(hm.A_STATUS)
        scenario.data(channel_symbol(rng, following, 30, mark=True))
        h = following

    # the same with a set that ends with a wrong TLAST
    fresh = rayleigh(rng, 300.0)
    scenario.channel(partial_set(fresh, 6, 0, 200))
    scenario.data(channel_symbol(rng, fresh, 60, last=False, mark=True))
    scenario.channel(partial_set(fresh, 6, 200, 1, last=True))
    scenario.idle(2)
    scenario.data(hm.DataBeats.select(channel_symbol(rng, fresh, 90), slice(60, 90)))
    scenario.drain()
    scenario.read(hm.A_STATUS)

    # a tone waits for a pair whose odd beat never comes, and the next first beat releases it without channel
    following = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(following, 6))
    scenario.data(channel_symbol(rng, following, 8, mark=True))
    fresh = rayleigh(rng, 300.0)
    scenario.channel(partial_set(fresh, 6, 0, 11))
    symbol = channel_symbol(rng, fresh, 40, mark=True)
    scenario.data(hm.DataBeats.select(symbol, slice(0, 10)))
    scenario.meet(2)
    scenario.model.hold_discard()
    scenario.data(hm.DataBeats.select(symbol, slice(10, 40)))
    scenario.channel(hm.ChannelBeats.channel_set(rayleigh(rng, 300.0), 6))
    scenario.drain()
    register_checks(scenario)
    return scenario


def start_inside_fresh(seed):
    scenario, rng, h = ingress_setup("start_inside_fresh", seed)

    # a marked start inside a symbol swaps to a set whose pair 0 is not written: tones 0 and 1 go without
    # channel, and the later tones trail the writer
    for length in (2, 20, qr_unit.SQR_DEPTH // 2):
        fresh = rayleigh(rng, 300.0)
        scenario.data(channel_symbol(rng, h, 40, last=False))
        scenario.channel(partial_set(fresh, 6, 0, length))
        scenario.data(channel_symbol(rng, fresh, length - length % 2, mark=True))
        scenario.channel(partial_set(fresh, 6, length, N_TONE - length, last=True))
        scenario.drain()
        scenario.read(hm.A_STATUS)
        scenario.data(channel_symbol(rng, fresh, 30))
        h = fresh
    scenario.drain()
    register_checks(scenario)
    return scenario


def claim_meets_swap(seed):
    scenario, rng, h = ingress_setup("claim_meets_swap", seed)

    # a set's first beat is taken one cycle before a marked start, so its claim waits in the channel slice
    # behind the swap, and the mark takes the ready set
    ready = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(ready, 6))
    scenario.data(channel_symbol(rng, h, 30, last=False))
    scenario.sync(2)
    closing = hm.DataBeats.select(channel_symbol(rng, h, 31), slice(30, 31))
    scenario.data(hm.DataBeats.concat([closing, channel_symbol(rng, ready, 40, mark=True)]))
    following = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(following, 6))
    scenario.drain()
    scenario.read(hm.A_STATUS)
    scenario.data(channel_symbol(rng, following, 20, mark=True))
    scenario.drain()
    register_checks(scenario)
    return scenario


def next_set_held(seed):
    rng = np.random.default_rng(seed)
    scenario = new_scenario("next_set_held", all_streams(hm.MOD_QPSK), 0x0008)
    current, following = rayleigh(rng, 300.0), rayleigh(rng, 300.0)
    held = N_TONE - 2

    # the PPDU-start symbol trails its set from the set's second beat on, and its last two tones wait for the
    # set's last beat, which the next set follows at full rate, so that set's claim is held behind the wait
    modulation, streams = tone_config(scenario, True)
    x, bits = transmit(rng, modulation, streams)
    symbol = hm.DataBeats.symbol(received(rng, current, x, 16.0), False, mark=True, ppdu=True)
    scenario.channel(partial_set(current, 16, 0, 1))
    scenario.meet(2)
    scenario.channel(partial_set(current, 16, 1, held - 1))
    scenario.data(hm.DataBeats.select(symbol, slice(0, held)), bits[:held])
    scenario.meet(2)
    scenario.channel(hm.ChannelBeats.concat([partial_set(current, 16, held, 2, last=True),
                                             hm.ChannelBeats.channel_set(following, 16)]))
    scenario.data(hm.DataBeats.select(symbol, slice(held, None)), bits[held:])
    scenario.drain()
    scenario.read(hm.A_STATUS)

    # the held set then serves the next symbol
    send_symbol(scenario, rng, following, 16.0, mark=True)
    scenario.drain()
    register_checks(scenario)
    return scenario


# two streams of QPSK and 16-QAM over RUs of a 256-tone symbol, the layout build's top-level check
def reduced_ppdu(seed):
    rng = np.random.default_rng(seed)
    scenario = Scenario("reduced_ppdu")
    for address in (hm.A_ID, hm.A_LATENCY, hm.A_STATUS):
        scenario.read(address)
    entries = [
        hm.ru_entry(0, True, False, 2, (1, 2), (hm.MOD_QAM16, hm.MOD_QAM16)),
        hm.ru_entry(40, True, False, 1, (3, 0), (hm.MOD_QPSK, hm.MOD_QPSK)),
        hm.ru_entry(90, False, False, 2, (0, 0), (hm.MOD_QPSK, hm.MOD_QPSK)),
        hm.ru_entry(110, True, False, 2, (4, 5), (hm.MOD_QPSK, hm.MOD_QAM16)),
        hm.ru_entry(0x100 | 180, True, False, 4, (6, 7, 0x55, 0x66), (hm.MOD_QPSK, hm.MOD_QPSK, hm.MOD_QAM64, hm.MOD_QAM4K)),
        hm.ru_entry(230, True, True, 2, (8, 9), (hm.MOD_QAM256, hm.MOD_QPSK)),
    ]
    scenario.write(hm.A_IRQ_ENABLE, 0x1F)
    scenario.write(hm.A_GAIN, 0x0008)
    scenario.write_ru(entries)

    # the last two entries name fields beyond the reduced build, which the table drops or saturates
    for word in range(8, 12):
        scenario.read(hm.A_RU_WINDOW + 4 * word)
    scenario.commit()
    skip = np.zeros(N_TONE, dtype=bool)
    skip[[0, 1, N_TONE // 2, N_TONE - 1]] = True
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, 16))
    phases = [(0, 0), (0x3000, 20), (0xC000, -12)]
    for number, (phase, slope) in enumerate(phases):
        send_symbol(scenario, rng, h, 16.0, skip, mark=number == 0, ppdu=number == 0, phase=phase, slope=slope)
    scenario.drain()
    register_checks(scenario)
    return scenario



# random traffic drawn from one seed, a few PPDUs of a few symbols each
MIX_SHORT_MAX = tones_of(600)


def mix_table(rng):
    """A table of 1 to 24 entries with random boundaries, ties and runs of adjacent tones included."""
    count = int(rng.integers(1, 25))
    if rng.random() < 0.3:
        base = int(rng.integers(0, N_TONE - count))
        first = base + np.cumsum(rng.integers(0, 3, size=count))
    else:
        first = np.sort(rng.integers(0, N_TONE, size=count))
    first[0] = int(rng.choice([0, 0, 0, first[0]]))
    if REDUCED_BUILD and rng.random() < 0.2:
        # first tone bits the build does not hold
        first = first | (int(rng.integers(1, 16)) << (N_TONE - 1).bit_length())
    codes = np.arange(8) if rng.random() < 0.1 else np.arange(7)
    entries = []
    for n in range(count):
        if rng.random() < 0.5:
            modulation = (int(rng.choice(codes)),) * 4
        else:
            modulation = tuple(int(code) for code in rng.choice(codes, size=4))
        entries.append(hm.ru_entry(int(first[n]) & 0xFFF, bool(rng.random() < 0.85), n == count - 1,
                                   int(rng.integers(1, 5)), tuple(int(v) for v in rng.integers(0, 256, size=4)),
                                   modulation))
    return entries


def mix_channel(rng):
    kind = rng.random()
    if kind < 0.55:
        h = rayleigh(rng, float(rng.uniform(80.0, 700.0)))
    elif kind < 0.7:
        h = clean_channel(rng, float(rng.uniform(300.0, 1500.0)))
    elif kind < 0.85:
        h = unitary_channel(rng, 200.0, 590.0)
    else:
        h = rayleigh(rng, 350.0)
        h[:, :, 1] = h[:, :, 0]
        h[:: int(rng.integers(2, 9)), :, N_STREAM - 1] = 0
    nv = int(rng.choice([0, 1, int(rng.integers(2, 65)), int(rng.integers(65, 4000)), 0xFFFF]))
    return h, nv


def mix_config(scenario, ppdu_start):
    """The tones' constellations and stream counts, or QPSK on every stream when no table will be walked."""
    model = scenario.model
    applies = model.commit_pending and ppdu_start
    if not (applies or model.ru_valid[model.active_ru]):
        return np.full((N_TONE, N_STREAM), hm.MOD_QPSK), np.full(N_TONE, N_STREAM)
    return tone_config(scenario, ppdu_start)


def random_mix(seed, name="random_mix"):
    rng = np.random.default_rng(seed)
    scenario = Scenario(name)
    model = scenario.model
    filled = [False, False]
    bank_h = [None, None]
    spare_h = rayleigh(rng, 300.0)

    def host_update():
        if model.commit_pending:
            # refused while the commit waits
            if rng.random() < 0.5:
                scenario.write(int(rng.choice([hm.A_GAIN, hm.A_CLIP, hm.A_DEADLINE, hm.A_RU_WINDOW])), 0x55)
            return
        if rng.random() < 0.6:
            scenario.write(hm.A_GAIN, 0 if rng.random() < 0.05 else int(2 ** rng.uniform(0.0, 14.5)))
        if rng.random() < 0.4:
            scenario.write(hm.A_CLIP, 0 if rng.random() < 0.05 else int(rng.integers(1, 128)))
        if rng.random() < 0.3:
            deadline = int(rng.choice([0, N_TONE - 1 + LATENCY + int(rng.integers(-40, 600)),
                                       LATENCY + int(rng.integers(0, 600))]))
            scenario.write(hm.A_DEADLINE, max(deadline, 0))
        shadow = 1 - model.active_ru
        if rng.random() < 0.85 or not filled[shadow]:
            scenario.write_ru(mix_table(rng))
            filled[shadow] = True
        scenario.commit()
        if rng.random() < 0.2:
            scenario.read(hm.A_CTRL)
            scenario.write(hm.A_RU_WINDOW + 8 * int(rng.integers(0, 256)), 0x1234)
        for _ in range(int(rng.integers(0, 3))):
            scenario.read(hm.A_RU_WINDOW + 4 * int(rng.integers(0, 48)))

    def give_set(alongside=None):
        h, nv = mix_channel(rng)
        flaw = rng.random() if alongside is None else 1.0
        if flaw < 0.05:
            # a short set that its early TLAST discards, and beats after it that are dropped
            scenario.channel(hm.ChannelBeats.channel_set(h[: int(rng.integers(1, N_TONE // 2))], nv))
            if rng.random() < 0.5:
                scenario.channel(hm.ChannelBeats(h[:3], nv, False, False))
        elif flaw < 0.09:
            # a set that the next first beat cuts short
            scenario.channel(partial_set(h, nv, 0, int(rng.integers(1, N_TONE // 2))))
        elif flaw < 0.12:
            # a whole set without TLAST on its last beat
            missing = hm.ChannelBeats.channel_set(h, nv)
            missing.last[-1] = False
            scenario.channel(missing)
        if alongside is not None:
            scenario.sync(2)
            scenario.data(alongside)
        scenario.channel(hm.ChannelBeats.channel_set(h, nv))
        bank_h[model.target_bank] = h

    def symbol(mark, ppdu, length, last):
        other = 1 - model.active_bank
        swaps = mark and model.banks[other].state in (hm.WRITING, hm.READY)
        h = bank_h[other if swaps else model.active_bank]
        h = spare_h if h is None else h
        modulation, streams = mix_config(scenario, mark and ppdu)
        x, _ = transmit(rng, modulation, streams)
        if rng.random() < 0.05:
            x = x * float(rng.choice([2.0, 6.0]))
        phase, slope = int(rng.integers(0, 65536)), int(rng.integers(-400, 400))
        y = received(rng, h, x, float(rng.choice([0.0, 4.0, 16.0, 48.0])), phase, slope)
        skip = rng.random(N_TONE) < float(rng.choice([0.0, 0.03, 0.3]))
        if rng.random() < 0.5:
            skip = skip | SKIPPED
        beats = hm.DataBeats.symbol(y[:length], skip[:length], mark=mark, ppdu=ppdu, phase=phase, slope=slope)
        beats.last[-1] = last
        if length > 1 and rng.random() < 0.1:
            # mark and ppdu bits on beats without start, which the port ignores
            beats.mark[1:] = rng.random(length - 1) < 0.2
            beats.ppdu[1:] = rng.random(length - 1) < 0.2
        return beats

    scenario.write(hm.A_IRQ_ENABLE, int(rng.integers(0, 32)))
    if rng.random() < 0.9:
        host_update()
    if rng.random() < 0.9:
        give_set()

    ppdus = int(rng.integers(1, 7 if REDUCED_BUILD else 4))
    for number in range(ppdus):
        # a PPDU start, then plain starts, midambles and starts with the PPDU flag alone
        flags = [(True, True)]
        for _ in range(int(rng.integers(0, 3))):
            kind = rng.random()
            flags.append((kind < 0.35, 0.35 <= kind < 0.45))
        for index, (mark, ppdu) in enumerate(flags):
            final = number == ppdus - 1 and index == len(flags) - 1
            shape = rng.random()
            if shape < 0.45 or final and shape < 0.8:
                length, last = N_TONE, shape > 0.02
            else:
                length = int(rng.integers(1, 5 if rng.random() < 0.3 else MIX_SHORT_MAX))
                last = shape < 0.8 or final
            if index > 0 and rng.random() < 0.05:
                # one-beat symbols, each cut by the next start, keep several deadline timers running
                count = int(rng.integers(4, 9))
                scenario.data(beats_of(rng, count, starts=range(count)))

            # a marked start between symbols that swaps in a set whose first beats are written, and its tones
            # trail the writer; inside a symbol its pair 0 might not be written yet
            trail = None
            fresh = mark and not model.in_symbol and model.banks[1 - model.active_bank].state == hm.INVALID
            if fresh and rng.random() < 0.3:
                h, nv = mix_channel(rng)
                written = int(rng.integers(2, min(300, N_TONE)))
                scenario.channel(partial_set(h, nv, 0, written))
                bank_h[model.target_bank] = h
                trail = partial_set(h, nv, written, N_TONE - written, last=True)
                ending = rng.random()
            beats = symbol(mark, ppdu, length, last)

            # the next start is marked when it begins a PPDU or is a midamble
            next_mark = not final and (index == len(flags) - 1 or flags[index + 1][0])
            shadow_after = model.active_ru if model.commit_pending else 1 - model.active_ru
            if trail is not None:
                # the start is taken before the set completes, so a PPDU start restarts the set counter first
                split = min(length, written - written % 2)
                scenario.data(hm.DataBeats.select(beats, slice(0, split)))
                following = None
                if ending < 0.25:
                    # the rest never comes, and the next set's first beat cuts the set short and releases the
                    # tone that waits for it
                    following = mix_channel(rng)
                    if split < length:
                        scenario.meet(2)
                        model.hold_discard()
                        scenario.data(hm.DataBeats.select(beats, slice(split, None)))
                    scenario.channel(hm.ChannelBeats.channel_set(*following))
                    split = length
                elif ending < 0.5:
                    # the next set follows at once, so its claim waits behind the trailing tones
                    following = mix_channel(rng)
                    trail = join_sets([trail, hm.ChannelBeats.channel_set(*following)])
                    if split < length:
                        scenario.meet(2)
                    scenario.channel(trail)
                elif split < length:
                    scenario.meet(2)
                    scenario.channel(trail)
                else:
                    scenario.channel(trail)
                if split < length:
                    scenario.data(hm.DataBeats.select(beats, slice(split, None)))
                if following is not None:
                    bank_h[model.target_bank] = following[0]
            elif index == 0 and filled[shadow_after] and rng.random() < 0.1:
                # the COMMIT write meets the PPDU start, so it waits for the next one
                scenario.sync(2)
                scenario.data(beats)
                scenario.commit()
            elif next_mark and rng.random() < 0.4:
                give_set(alongside=beats)
            elif mark and rng.random() < 0.08:
                # the first beat of a set meets the marked start
                scenario.sync(2)
                scenario.data(beats)
                give_set()
            else:
                scenario.data(beats)

            if index == 0 and length == N_TONE and rng.random() < 0.3:
                # a whole symbol, so the PPDU-start tone has left and the output side has restarted
                counter_reads(scenario)
            if last and rng.random() < 0.04:
                scenario.data(hm.DataBeats(y_stray(rng, 3), False, False, False, False, 0, 0, False))
            if rng.random() < 0.3:
                scenario.idle(int(rng.integers(1, 400)))
            if rng.random() < 0.15:
                scenario.drain()
                register_checks(scenario)
                if rng.random() < 0.5:
                    scenario.write(hm.A_IRQ_STATUS, int(rng.integers(0, 32)))
                if rng.random() < 0.3:
                    scenario.write(hm.A_IRQ_ENABLE, int(rng.integers(0, 32)))
                    scenario.check_irq()
            if not final and index < len(flags) - 1 and rng.random() < 0.15:
                host_update()
            if next_mark and rng.random() < 0.5 and model.banks[1 - model.active_bank].state == hm.INVALID:
                give_set()
        if number < ppdus - 1 and rng.random() < 0.85:
            host_update()

    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_STATUS)
    return scenario


def join_sets(parts):
    return hm.ChannelBeats(np.concatenate([part.h for part in parts]), np.concatenate([part.nv for part in parts]),
                           np.concatenate([part.first for part in parts]), np.concatenate([part.last for part in parts]))


def y_stray(rng, count):
    return rng.integers(-400, 400, size=(count, N_RX, 2))


# a priori scenarios
def set_apriori(scenario, enable, gain_code, refused=False, wait=0):
    value = int(enable) | (wait & 0xF) << hm.AP_WAIT_SHIFT | (gain_code & 0x7FFF) << hm.AP_GAIN_SHIFT
    if scenario.write(hm.A_APRIORI, value) != refused:
        raise hm.ModelError(f"{scenario.name}: APRIORI write {'taken' if refused else 'refused'} unexpectedly")


def apriori_random(rng, count=N_TONE, keep=0.9):
    """Random a priori bytes, a third of them small, the rest anywhere from -128 to 127, with a share of
    bytes whose TKEEP bit is low."""
    shape = (count, N_STREAM, LANE_LLR)
    small = rng.integers(-8, 9, size=shape)
    wide = rng.integers(-128, 128, size=shape)
    llr = np.where(rng.random(shape) < 0.33, small, wide)
    return llr, rng.random(shape) < keep


def disagreeing(bits, magnitude=127):
    """A priori bytes of the given magnitude against the sent label bits (positive favours 0)."""
    return np.where(bits != 0, magnitude, -magnitude)


def apriori_symbol(llr, keep=True, ppdu=0, symbol=0, last=True):
    """The a priori stream of one data symbol, tagged with its PPDU and symbol number. last puts TLAST on its
    final beat, which ends the PPDU's stream."""
    return hm.AprioriBeats.symbol_stream(llr, keep, ppdu, symbol, last=last)


def apriori_values(llr, keep):
    return np.where(keep, llr, 0)


def require_joined(scenario, out, llr, keep, rows=None):
    """Every listed beat of out (all by default) joined the a priori bytes of its own tone."""
    rows = np.arange(len(out)) if rows is None else np.asarray(rows)
    want = apriori_values(llr, keep)[out.tone[rows]]
    wrong = (out.ap_source[rows] < 0) | (out.ap_llr[rows] != want).reshape(len(rows), -1).any(axis=1)
    if wrong.any():
        raise hm.ModelError(f"{scenario.name}: {int(wrong.sum())} tones miss their own a priori beat, first tone "
                            f"{out.tone[rows[wrong][0]]}")


def require_zero(scenario, out, rows=None):
    rows = np.arange(len(out)) if rows is None else np.asarray(rows)
    if (out.ap_source[rows] >= 0).any() or out.ap_llr[rows].any():
        raise hm.ModelError(f"{scenario.name}: tones that must use zero bytes joined a priori beats")


def every_constellation_table(streams_cycle=True):
    """Entries of 256 tones over every constellation code, stream counts 1 to N_STREAM in turn and mixed
    constellations across the streams of some entries."""
    codes = hm.build_modulations()
    count = 16
    step = N_TONE // count
    entries = []
    for n in range(count):
        code = codes[n % len(codes)]
        streams = 1 + n % N_STREAM if streams_cycle else N_STREAM
        if n % 3 == 2:
            modulation = tuple(codes[(n + t) % len(codes)] for t in range(4))
        else:
            modulation = (code,) * 4
        entries.append(hm.ru_entry(n * step, True, n == count - 1, streams, tuple(range(n * 4 + 1, n * 4 + 5)), modulation))
    return entries


def ap_symbol(scenario, rng, h, apriori=None, noise=16.0, gap=0, wait=False, meet=False, skip=SKIPPED, pair=(0, 0),
              last=True, **flags):
    """A data symbol over h whose tag fields are pair (PPDU, symbol) and, when apriori is given, its a priori
    stream: beats, or (llr, keep) or a function of the sent bits that gives them, tagged with pair and with
    TLAST on the final beat when last is set. Returns the LLR beats, the sent bits and the received samples."""
    modulation, streams = tone_config(scenario, flags.get("mark", False) and flags.get("ppdu", False))
    x, bits = transmit(rng, modulation, streams)
    y = received(rng, h, x, noise)
    if apriori is not None:
        if callable(apriori):
            apriori = apriori(bits)
        beats = apriori if isinstance(apriori, hm.AprioriBeats) else apriori_symbol(*apriori, *pair, last=last)
        if meet:
            scenario.meet(2)
        scenario.apriori(beats, gap, wait)
    out = scenario.data(hm.DataBeats.symbol(y, skip, ppdu_number=pair[0], symbol_number=pair[1], **flags))
    return out, bits, y


def ap_zero(seed):
    """The same symbols detected without a priori information and with every kept byte 0 (the bytes whose
    TKEEP bit is low hold random values), which must give equal LLR beats."""
    rng = np.random.default_rng(seed)
    table = every_constellation_table()
    scenario = new_scenario("ap_zero", table, 0x0040, arm=True)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, 12))
    modulation, streams = tone_config(scenario, True)
    x, _ = transmit(rng, modulation, streams)
    y = received(rng, h, x, 4.0 * np.sqrt(12))
    phase = (0x3000, -11)
    off = scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=True, ppdu=True, phase=phase[0], slope=phase[1]))

    set_apriori(scenario, True, 0x7FFF)
    scenario.read(hm.A_APRIORI)
    scenario.write_ru(table)
    scenario.commit()
    _, keep = apriori_random(rng)
    junk = rng.integers(-128, 128, size=keep.shape)
    scenario.apriori(apriori_symbol(np.where(keep, 0, junk), keep, ppdu=1), wait=True)
    on = scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=True, ppdu=True, phase=phase[0], slope=phase[1], ppdu_number=1))
    require_joined(scenario, on, np.zeros(keep.shape, dtype=np.int64), keep)
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_APRIORI)
    scenario.equal_outputs = [(off, on)]
    return scenario


RANDOM_NV = 20
RANDOM_GAIN = 0x0020


def ap_random(seed):
    rng = np.random.default_rng(seed)
    table = every_constellation_table()
    scenario = new_scenario("ap_random", table, RANDOM_GAIN, apriori=0x2000)
    h = rayleigh(rng, 320.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, RANDOM_NV))

    # a gain_A of 2 with the stream ahead of the data, then 0.3 with a priori beats met by their data beats
    first = apriori_random(rng)
    out, _, _ = ap_symbol(scenario, rng, h, first, 4.0 * np.sqrt(RANDOM_NV), wait=True, mark=True, ppdu=True,
                          pair=(0, 0))
    require_joined(scenario, out, *first)
    set_apriori(scenario, True, 0x04CD)
    scenario.write_ru(table)
    scenario.commit()
    second = apriori_random(rng, keep=0.97)
    out, _, _ = ap_symbol(scenario, rng, h, second, 4.0 * np.sqrt(RANDOM_NV), meet=True, mark=True, ppdu=True,
                          phase=0x7000, slope=17, pair=(1, 0))
    require_joined(scenario, out, *second)
    scenario.drain()
    register_checks(scenario)
    return scenario


STRONG_NV = 400
STRONG_GAIN = 0x0040


def ap_strong(seed):
    """BPSK and QPSK with every a priori byte at 127 against the sent bit, first at the gain_A that matches the
    LLR gain (4 against 1/4) and then at the largest, where the a priori information outweighs the received
    point more often."""
    rng = np.random.default_rng(seed)
    half = N_TONE // 2
    table = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_BPSK,) * 4),
        hm.ru_entry(half, True, True, N_STREAM, (5, 6, 7, 8), (hm.MOD_QPSK,) * 4),
    ]
    scenario = new_scenario("ap_strong", table, STRONG_GAIN, apriori=0x4000)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, STRONG_NV))
    noise = 4.0 * np.sqrt(STRONG_NV)
    for number in range(2):
        if number:
            set_apriori(scenario, True, 0x7FFF)
            scenario.write_ru(table)
            scenario.commit()
        out, bits, _ = ap_symbol(scenario, rng, h, lambda bits: (disagreeing(bits), True), noise, wait=number == 0,
                                 mark=True, ppdu=True, pair=(number, 0))
        require_joined(scenario, out, disagreeing(bits), True)
    scenario.drain()
    register_checks(scenario)
    return scenario


def ap_saturation(seed):
    """|L_A| = 127 on every bit. The first half of the tones alternates the noise codes 16,384 (the largest of
    the unsaturated range) and 65,535, the second half has a small noise code and a strong channel, so the
    a posteriori values saturate. The first symbol runs at the largest gain_A, the second at a damped one."""
    rng = np.random.default_rng(seed)
    table = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QAM64,) * 4),
        hm.ru_entry(tones_of(1024), True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QPSK,) * 4),
        hm.ru_entry(tones_of(2048), True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QAM16,) * 4),
        hm.ru_entry(tones_of(3072), True, True, N_STREAM, (1, 2, 3, 4), (hm.MOD_BPSK,) * 4),
    ]
    scenario = new_scenario("ap_saturation", table, 0x0400, apriori=0x7FFF)
    half = N_TONE // 2
    h = rayleigh(rng, 300.0)
    h[half:] = rayleigh(rng, 500.0, N_TONE - half)
    nv = np.where(np.arange(N_TONE) % 2 == 0, 16384, 0xFFFF)
    nv[half:] = 2
    scenario.channel(hm.ChannelBeats.channel_set(h, nv))
    noise = (4.0 * np.sqrt(nv))[:, None]
    for number, gain_code in enumerate((0x7FFF, 0x0200)):
        if number:
            set_apriori(scenario, True, gain_code)
            scenario.write_ru(table)
            scenario.commit()
        modulation, streams = tone_config(scenario, True)
        x, bits = transmit(rng, modulation, streams)
        y = np.einsum("trc,tc->tr", complex_of(h), x)
        y = y + (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * noise / np.sqrt(2)
        signs = rng.random(bits.shape) < 0.5
        # random signs on the noisy half, agreeing with the sent bits on the clean half so the sum saturates
        agree = -disagreeing(bits)
        llr = np.where(signs, 127, -127)
        llr[half:] = agree[half:]
        scenario.apriori(apriori_symbol(llr, ppdu=number), wait=number == 0)
        out = scenario.data(hm.DataBeats.symbol(to_ints(y), SKIPPED, mark=True, ppdu=True, ppdu_number=number))
        require_joined(scenario, out, llr, True)
    scenario.drain()
    register_checks(scenario)
    return scenario


# noise code and LLR gain of most a priori scenarios, which keep most LLRs inside the 8-bit range
AP_NV = 400
AP_NOISE = 4.0 * np.sqrt(AP_NV)
AP_GAIN = 0x0040


SWITCH_SHORT = tones_of(64)
SWITCH_EXTRA = 3


def ap_enable_switch(seed):
    """The enable switched at PPDU starts: on with its a priori stream presented early (before the commit
    even), then a symbol whose a priori stream comes after its data beats, off for a short PPDU, on again
    with the a priori beat met by its PPDU-start data beat, off, and on for a short PPDU whose start beat is
    presented in the cycle after the COMMIT completes and must still join its own a priori beat. The sender
    numbers the PPDUs 0 to 5 whether the enable is set or not."""
    rng = np.random.default_rng(seed)
    table = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QPSK,) * 4),
        hm.ru_entry(tones_of(2000), True, True, N_STREAM, (5, 6, 7, 8), (hm.MOD_QAM16,) * 4),
    ]
    scenario = new_scenario("ap_enable_switch", table, AP_GAIN, arm=True)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, AP_NV))

    def short_ppdu(number):
        return hm.DataBeats.symbol(y[:SWITCH_SHORT], False, mark=True, ppdu=True, ppdu_number=number)

    # PPDU 0 off: a short PPDU, cut by its early TLAST
    y = received(rng, h, random_symbols(rng, hm.MOD_QPSK, N_STREAM), AP_NOISE)
    scenario.data(short_ppdu(0))

    # PPDU 1 on, refused while the commit is pending, read back as the shadow value
    set_apriori(scenario, True, 0x1000)
    scenario.write_ru(table)
    scenario.commit()
    set_apriori(scenario, False, 0x0001, refused=True)
    scenario.read(hm.A_APRIORI)
    scenario.read(hm.A_CTRL)
    # the stream of PPDU 1 is longer than its data by SWITCH_EXTRA beats, which PPDU 2 drops with the enable off
    for number, gap in enumerate((0, 20)):
        stream = apriori_random(rng)
        beats = apriori_symbol(*stream, 1, number, last=False)
        if number:
            beats = hm.AprioriBeats.concat([beats, apriori_symbol(*apriori_random(rng, SWITCH_EXTRA), 1, 2)])
        out, _, _ = ap_symbol(scenario, rng, h, beats, AP_NOISE, gap=gap, wait=True, mark=number == 0,
                              ppdu=number == 0, pair=(1, number))
        require_joined(scenario, out, *stream)

    # PPDU 2 off again, short
    set_apriori(scenario, False, 0x1000)
    scenario.write_ru(table)
    scenario.commit()
    require_zero(scenario, scenario.data(short_ppdu(2)))
    if scenario.model.apriori_pairing.waiting or scenario.model.apriori_pairing.dropped != SWITCH_EXTRA:
        raise hm.ModelError("ap_enable_switch: PPDU 2 does not drop the rest of PPDU 1's stream")
    scenario.drain()
    counter_reads(scenario)

    # PPDU 3 on
    set_apriori(scenario, True, 0x0800)
    scenario.write_ru(table)
    scenario.commit()
    stream = apriori_random(rng)
    out, _, _ = ap_symbol(scenario, rng, h, stream, AP_NOISE, meet=True, mark=True, ppdu=True, pair=(3, 0))
    require_joined(scenario, out, *stream)
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_APRIORI)

    # PPDU 4 off, then PPDU 5 on by a COMMIT that completes in the cycle before the PPDU-start beat is
    # presented, with a beat outside any symbol taking the COMMIT's cycle
    set_apriori(scenario, False, 0x0800)
    scenario.write_ru(table)
    scenario.commit()
    scenario.data(short_ppdu(4))
    scenario.drain()
    set_apriori(scenario, True, 0x0C00)
    scenario.write_ru(table)
    llr, keep = apriori_random(rng, SWITCH_SHORT)
    scenario.apriori(apriori_symbol(llr, keep, ppdu=5), wait=True)
    modulation, streams = tone_config(scenario, True)
    x, _ = transmit(rng, modulation, streams)
    short = hm.DataBeats.symbol(received(rng, h, x, AP_NOISE)[:SWITCH_SHORT], False, mark=True, ppdu=True, ppdu_number=5)
    scenario.sync(2)
    scenario.commit()
    out = scenario.data(hm.DataBeats.concat([beats_of(rng, 1), short]))
    require_joined(scenario, out, llr, keep)
    if scenario.model.counters[hm.C_APRIORI] or scenario.model.last_counters[hm.C_APRIORI]:
        raise hm.ModelError("ap_enable_switch: a priori framing events without a misframed stream")
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_APRIORI)
    return scenario


# ap_framing tones and lengths
FRAMING_MISTAKE = tones_of(3000)
FRAMING_TAIL = tones_of(96)
FRAMING_HEAD = tones_of(40)
FRAMING_CUT = tones_of(3500)
FRAMING_EARLY = tones_of(3500)
FRAMING_STRAY = 20
FRAMING_EXTRA = tones_of(32)
VARIANT_TONES = tones_of(200)
VARIANT_END = tones_of(190)
VARIANT_GAP = 400
LONG_TONES = 16
LONG_PAST = 2
LONG_DISABLED = 9
DISABLED_TONES = 8
LOWER_CUT = 4
LOWER_TONES = 16
LOWER_IDLE = 8


def with_extras(beats, extras):
    """The beats with more beats put in after the listed positions, in the order given."""
    parts, previous = [], 0
    for position, extra in sorted(extras, key=lambda item: item[0]):
        parts += [hm.AprioriBeats.select(beats, slice(previous, position + 1)), extra]
        previous = position + 1
    return hm.AprioriBeats.concat(parts + [hm.AprioriBeats.select(beats, slice(previous, None))])


def stray_beat(rng, ppdu, symbol, tone):
    llr, keep = apriori_random(rng, 1)
    return hm.AprioriBeats(llr, keep, ppdu, symbol, tone)


def framing_counts(scenario, apriori, framing):
    model = scenario.model
    if (model.counters[hm.C_APRIORI], model.counters[hm.C_FRAMING]) != (apriori, framing):
        raise hm.ModelError(f"ap_framing: counters 9 and 4 are {model.counters[hm.C_APRIORI]} and "
                            f"{model.counters[hm.C_FRAMING]}, want {apriori} and {framing}")


def ap_framing(seed):
    """Misframed data and a priori streams in PPDU 0, each followed by symbols that join their own a priori
    beats, then PPDU 1 that joins its own stream, and PPDUs 2 to 4 that carry the same short streams with the
    a priori source early, level with the data and late, which must give the same LLR beats. PPDU 5's stream
    runs past its data through LONG_DISABLED PPDUs with the enable clear, and PPDU 15, which sets it again,
    joins its own beats and has a symbol cut by the start of a lower one, which takes zero bytes."""
    rng = np.random.default_rng(seed)
    table = all_streams(hm.MOD_QAM16)
    scenario = new_scenario("ap_framing", table, AP_GAIN, apriori=0x4000)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, AP_NV))

    def data_symbol(ppdu_number, symbol_number, skip=SKIPPED, **flags):
        modulation, streams = tone_config(scenario, flags.get("mark", False) and flags.get("ppdu", False))
        x, _ = transmit(rng, modulation, streams)
        return hm.DataBeats.symbol(received(rng, h, x, AP_NOISE), skip, ppdu_number=ppdu_number,
                                   symbol_number=symbol_number, **flags)

    def short_symbol(ppdu_number, symbol_number, tones, **flags):
        beats = hm.DataBeats.select(data_symbol(ppdu_number, symbol_number, False, **flags), slice(0, tones))
        beats.last[-1] = True
        return beats

    def stream(symbol, ppdu=0, last=False):
        llr, keep = apriori_random(rng)
        return llr, keep, apriori_symbol(llr, keep, ppdu, symbol, last)

    # 0: well framed, with a beat of an earlier PPDU ahead, a repeated beat and a late beat of an earlier tone
    llr, keep, beats = stream(0)
    beats = with_extras(beats, [(-1, stray_beat(rng, 15, 3, 7)), (tones_of(99), hm.AprioriBeats.select(beats, [tones_of(99)])),
                                (tones_of(200), hm.AprioriBeats.select(beats, [tones_of(50)]))])
    scenario.apriori(beats, wait=True)
    out = scenario.data(data_symbol(0, 0, mark=True, ppdu=True))
    require_joined(scenario, out, llr, keep)
    framing_counts(scenario, 0, 0)

    # 1: a data symbol without its start bit, whose beats the data framing drops; its a priori beats are
    # dropped when symbol 2 is considered
    scenario.apriori(stream(1)[2])
    lost = data_symbol(0, 1)
    lost.start[0] = False
    if len(scenario.data(lost)):
        raise hm.ModelError("ap_framing: a data symbol without its start bit gives LLR beats")

    # 2: a start bit set by mistake on tone FRAMING_MISTAKE opens a cut-in symbol with the same tag fields,
    # which uses zero bytes and ends at the TLAST of symbol 2
    llr, keep, beats = stream(2)
    scenario.apriori(beats)
    cut = data_symbol(0, 2)
    cut.start[FRAMING_MISTAKE] = True
    out = scenario.data(cut)
    require_joined(scenario, out, llr, keep, np.arange(FRAMING_MISTAKE))
    require_zero(scenario, out, np.arange(FRAMING_MISTAKE, N_TONE))
    framing_counts(scenario, 1, 2)

    # 3: well framed, after the rest of symbol 2's stream is dropped
    llr, keep, beats = stream(3)
    scenario.apriori(beats)
    out = scenario.data(data_symbol(0, 3))
    require_joined(scenario, out, llr, keep)

    # 4 and 5: two errors in a row, the last FRAMING_TAIL a priori beats of symbol 4 missing and then the first
    # FRAMING_HEAD of symbol 5, one event each
    llr, keep, beats = stream(4)
    scenario.apriori(hm.AprioriBeats.select(beats, slice(0, N_TONE - FRAMING_TAIL)))
    following = stream(5)
    scenario.apriori(hm.AprioriBeats.select(following[2], slice(FRAMING_HEAD, None)))
    out = scenario.data(data_symbol(0, 4))
    require_joined(scenario, out, llr, keep, np.arange(N_TONE - FRAMING_TAIL))
    require_zero(scenario, out, np.arange(N_TONE - FRAMING_TAIL, N_TONE))
    framing_counts(scenario, 2, 2)
    counter_reads(scenario)
    llr, keep, _ = following
    out = scenario.data(data_symbol(0, 5))
    require_zero(scenario, out, np.arange(FRAMING_HEAD))
    require_joined(scenario, out, llr, keep, np.arange(FRAMING_HEAD, N_TONE))
    framing_counts(scenario, 3, 2)

    # 6 and 7: symbol 6 well framed up to tone FRAMING_CUT, where the start of symbol 7 cuts it short; tone 0
    # of symbol 7 uses zero bytes and its later tones join. Symbol 7 ends early by a TLAST on tone
    # FRAMING_EARLY and is followed by beats outside a symbol, and PPDU 0's stream ends with a symbol 8
    # whose data never come. The rest of both streams is dropped when PPDU 1 starts.
    llr, keep, beats = stream(6)
    scenario.apriori(beats)
    cut_llr, cut_keep, cut_beats = stream(7)
    scenario.apriori(cut_beats)
    extra = hm.AprioriBeats.select(stream(8)[2], slice(0, FRAMING_EXTRA))
    extra.last[-1] = True
    scenario.apriori(extra)
    early = hm.DataBeats.select(data_symbol(0, 7), slice(0, FRAMING_EARLY + 1))
    early.last[-1] = True
    out = scenario.data(hm.DataBeats.concat([hm.DataBeats.select(data_symbol(0, 6), slice(0, FRAMING_CUT)), early]))
    require_joined(scenario, out, llr, keep, np.arange(FRAMING_CUT))
    require_zero(scenario, out, [FRAMING_CUT])
    require_joined(scenario, out, cut_llr, cut_keep, np.arange(FRAMING_CUT + 1, len(out)))
    framing_counts(scenario, 4, 4)
    stray = beats_of(rng, FRAMING_STRAY, lasts=[FRAMING_STRAY - 1])
    if len(scenario.data(stray)):
        raise hm.ModelError("ap_framing: beats outside a symbol give LLR beats")

    # PPDU 1 joins its own stream, and PPDU 0's four events are its last count
    llr, keep, beats = stream(0, ppdu=1, last=True)
    scenario.apriori(beats)
    out = scenario.data(data_symbol(1, 0, mark=True, ppdu=True))
    require_joined(scenario, out, llr, keep)
    if scenario.model.last_counters[hm.C_APRIORI] != 4 or scenario.model.counters[hm.C_APRIORI] != 0:
        raise hm.ModelError("ap_framing: PPDU 0 does not end with four a priori framing events")
    scenario.drain()
    counter_reads(scenario)

    # PPDUs 2 to 4: two short symbols each. The first misses the a priori beat of tone 50, repeats one beat,
    # carries a late beat of an earlier tone and one past its data's TLAST. The second's stream ends with
    # TLAST before its data do, so its last tones use zero bytes.
    tones = VARIANT_TONES
    llr, keep = apriori_random(rng, 2 * tones)
    variants = []
    for ppdu, delivery in ((2, "early"), (3, "level"), (4, "late")):
        shorts = []
        for number in range(2):
            beats = hm.DataBeats.select(data_symbol(ppdu, number, mark=number == 0, ppdu=number == 0), slice(0, tones))
            beats.last[-1] = True
            shorts.append(beats)
        if not variants:
            samples = [beats.y for beats in shorts]
        for beats, y in zip(shorts, samples):
            beats.y[:] = y
        first = apriori_symbol(llr[:tones], keep[:tones], ppdu, 0, last=False)
        first = hm.AprioriBeats.concat([hm.AprioriBeats.select(first, slice(0, tones_of(50))),
                                        hm.AprioriBeats.select(first, slice(tones_of(50) + 1, None)),
                                        stray_beat(rng, ppdu, 0, tones)])
        first = with_extras(first, [(tones_of(120) - 1, hm.AprioriBeats.select(first, [tones_of(120) - 1])),
                                    (tones_of(150) - 1, hm.AprioriBeats.select(first, [tones_of(10)]))])
        second = apriori_symbol(llr[tones : tones + VARIANT_END], keep[tones : tones + VARIANT_END], ppdu, 1)
        streams = hm.AprioriBeats.concat([first, second])
        if delivery == "early":
            scenario.apriori(streams)
            scenario.drain()
            scenario.idle(VARIANT_GAP)
        elif delivery == "level":
            scenario.meet(2)
            scenario.apriori(streams)
        else:
            scenario.apriori(streams, VARIANT_GAP, True)
        outs = [scenario.data(beats) for beats in shorts]
        require_joined(scenario, outs[0], llr[:tones], keep[:tones], np.flatnonzero(outs[0].tone != tones_of(50)))
        require_zero(scenario, outs[0], [tones_of(50)])
        require_joined(scenario, outs[1], llr[tones:], keep[tones:], np.arange(VARIANT_END))
        require_zero(scenario, outs[1], np.arange(VARIANT_END, tones))
        if scenario.model.counters[hm.C_APRIORI] != 2:
            raise hm.ModelError(f"ap_framing: the {delivery} variant counts {scenario.model.counters[hm.C_APRIORI]} events")
        variants.append(hm.LlrBeats.concat(outs))
    scenario.equal_outputs = [(variants[0], variants[1]), (variants[0], variants[2])]

    # PPDU 5: the stream runs LONG_PAST tones past the data's TLAST and on through a symbol 1 that never
    # comes. The commit for PPDU 6 clears the enable, and the rest is dropped once PPDU 6 starts, while the
    # port keeps taking beats. After LONG_DISABLED PPDUs field 5 lies above the current PPDU 14, so a rest
    # still held at the port until the enable returns would meet PPDU 15 as a later PPDU. The disabled PPDUs
    # last long enough for the rest to drain, at one beat a cycle, before PPDU 14 starts.
    llr, keep = apriori_random(rng, LONG_TONES + LONG_PAST)
    scenario.apriori(hm.AprioriBeats.concat([apriori_symbol(llr, keep, 5, 0, last=False),
                                             apriori_symbol(*apriori_random(rng, LONG_TONES), 5, 1)]))
    out = scenario.data(short_symbol(5, 0, LONG_TONES, mark=True, ppdu=True))
    require_joined(scenario, out, llr, keep)
    dropped = scenario.model.apriori_pairing.dropped
    set_apriori(scenario, False, 0x4000)
    scenario.write_ru(table)
    scenario.commit()
    for number in range(6, 6 + LONG_DISABLED):
        require_zero(scenario, scenario.data(short_symbol(number, 0, DISABLED_TONES, mark=True, ppdu=True)))
    if scenario.model.apriori_pairing.dropped - dropped != LONG_TONES + LONG_PAST:
        raise hm.ModelError("ap_framing: the PPDUs with the enable clear do not drop the rest of PPDU 5's stream")
    set_apriori(scenario, True, 0x4000)
    scenario.write_ru(table)
    scenario.commit()

    # PPDU 15 joins its own symbol 0. Its stream waits for the commit, because PPDU 15 lies more than seven
    # above the PPDUs before 8, whose heads the slice would drop as earlier. Symbol 1 is cut after LOWER_CUT
    # tones by the start of a symbol numbered 0, in that order on both ports, with the data port idle before
    # the cut-in start so that the cut-in stream's beats are dropped as below the next tone of symbol 1. Every
    # tone of the cut-in symbol takes zero bytes with one event, and symbol 2 drops the rest and joins its own
    # stream.
    ppdu = 5 + LONG_DISABLED + 1
    values = [apriori_random(rng, LONG_TONES) for _ in range(3)]
    scenario.apriori(hm.AprioriBeats.concat([apriori_symbol(*values[0], ppdu, 0, last=False),
                                             apriori_symbol(*(part[:LOWER_CUT] for part in values[1]), ppdu, 1,
                                                            last=False),
                                             apriori_symbol(*apriori_random(rng, LOWER_TONES), ppdu, 0, last=False),
                                             apriori_symbol(*values[2], ppdu, 2)]), wait=True)
    out = scenario.data(short_symbol(ppdu, 0, LONG_TONES, mark=True, ppdu=True))
    require_joined(scenario, out, *values[0])
    if scenario.model.last_counters[hm.C_APRIORI] or scenario.model.counters[hm.C_APRIORI]:
        raise hm.ModelError("ap_framing: the stream of PPDU 5 and the disabled PPDUs raise a priori framing events")
    cut = hm.DataBeats.select(data_symbol(ppdu, 1, False), slice(0, LOWER_CUT))
    out = scenario.data(cut)
    require_joined(scenario, out, *values[1])
    scenario.idle(LOWER_IDLE)
    out = scenario.data(short_symbol(ppdu, 0, LOWER_TONES))
    require_zero(scenario, out)
    framing_counts(scenario, 1, 3)
    out = scenario.data(short_symbol(ppdu, 2, LONG_TONES))
    require_joined(scenario, out, *values[2])
    framing_counts(scenario, 1, 4)

    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_IRQ_STATUS)
    scenario.write(hm.A_IRQ_STATUS, 1 << hm.IRQ_APRIORI)
    scenario.read(hm.A_IRQ_STATUS)
    scenario.check_irq()
    return scenario


LATE_SPLIT = tones_of(2000)
LATE_GAP = 300


def ap_late(seed):
    """An a priori stream that comes late at tone 0 and again at tone LATE_SPLIT, an RU switch from four
    streams to one, a midamble swap while the output is frozen, and a midamble without a new set (missing
    channel), all with the enable on."""
    rng = np.random.default_rng(seed)
    table = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QAM16,) * 4),
        hm.ru_entry(tones_of(2048), True, False, 1, (9, 0, 0, 0), (hm.MOD_QAM64, 0, 0, 0)),
        hm.ru_entry(tones_of(3000), True, True, N_STREAM, (5, 6, 7, 8), (hm.MOD_QPSK,) * 4),
    ]
    scenario = new_scenario("ap_late", table, AP_GAIN, apriori=0x3000)
    first, second = rayleigh(rng, 300.0), rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(first, AP_NV))

    # the data port waits at tone 0 and at tone LATE_SPLIT
    modulation, streams = tone_config(scenario, True)
    x, _ = transmit(rng, modulation, streams)
    symbol = hm.DataBeats.symbol(received(rng, first, x, AP_NOISE), SKIPPED, mark=True, ppdu=True)
    llr, keep = apriori_random(rng)
    beats = apriori_symbol(llr, keep, last=False)
    outs = []
    for part in (slice(0, LATE_SPLIT), slice(LATE_SPLIT, None)):
        scenario.apriori(hm.AprioriBeats.select(beats, part), LATE_GAP, True)
        outs.append(scenario.data(hm.DataBeats.select(symbol, part)))
    require_joined(scenario, hm.LlrBeats.concat(outs), llr, keep)

    scenario.channel(hm.ChannelBeats.channel_set(second, AP_NV))
    scenario.idle(SETTLE_CYCLES)
    stream = apriori_random(rng)
    out, _, _ = ap_symbol(scenario, rng, second, stream, AP_NOISE, mark=True, pair=(0, 1), last=False)
    require_joined(scenario, out, *stream)

    # the first beat of a third set meets the last midamble start, and both are taken before the first beat
    # reaches the channel head, so the mark finds nothing to swap in and the set claims the other bank after it
    stream = apriori_random(rng)
    scenario.apriori(apriori_symbol(*stream, 0, 2))
    modulation, streams = tone_config(scenario, False)
    x, _ = transmit(rng, modulation, streams)
    scenario.meet(2)
    out = scenario.data(hm.DataBeats.symbol(received(rng, second, x, AP_NOISE), SKIPPED, mark=True, symbol_number=2))
    scenario.channel(hm.ChannelBeats.channel_set(rayleigh(rng, 300.0), AP_NV))
    require_joined(scenario, out, *stream)
    if scenario.model.events[-1] != ("channel_set", 1 - scenario.model.active_bank) or out.no_channel.any():
        raise hm.ModelError("ap_late: the set that meets the last midamble is not claimed after the mark")
    scenario.drain()
    register_checks(scenario)
    return scenario


FULLRATE_SYMBOLS = 3
FULLRATE_NV = 16
FULLRATE_GAIN = 0x0020


def ap_fullrate(seed):
    """Back-to-back 4096-QAM symbols with the enable on and the a priori stream presented ahead of the data, so
    that the data port takes every beat, start beats included, in the cycle it is presented."""
    rng = np.random.default_rng(seed)
    scenario = new_scenario("ap_fullrate", all_streams(hm.MOD_QAM4K), FULLRATE_GAIN, apriori=0x1000)
    h = clean_channel(rng)
    scenario.channel(hm.ChannelBeats.channel_set(h, FULLRATE_NV))

    # the stream starts with the channel set, the data once every pair is written
    streams = [apriori_random(rng) for _ in range(FULLRATE_SYMBOLS)]
    for number, (llr, keep) in enumerate(streams):
        scenario.apriori(apriori_symbol(llr, keep, symbol=number, last=number == FULLRATE_SYMBOLS - 1),
                         wait=number == 0)
    scenario.idle(SETTLE_CYCLES)
    for number, stream in enumerate(streams):
        modulation, streams_used = tone_config(scenario, number == 0)
        x, _ = transmit(rng, modulation, streams_used)
        y = received(rng, h, x, 0.5)
        out = scenario.data(hm.DataBeats.symbol(y, SKIPPED, mark=number == 0, ppdu=number == 0, symbol_number=number))
        require_joined(scenario, out, *stream)
    scenario.drain()
    register_checks(scenario)
    return scenario


RESET_SHORT = tones_of(16)


def ap_reset(seed):
    """Right after a reset: the first RESET_SHORT a priori beats of PPDU 1, as a source that did not discard a
    stream cut by the reset would present them, a short PPDU-start symbol, the first channel beat and an APB
    read in the first cycle. The port flushes, so the beats are taken and discarded. PPDU 0 runs with the
    enable clear, and STATUS bit 11 reads 1 until the AP_ARM write that follows the commit for PPDU 1. PPDU 1
    then joins its own stream, presented after STATUS bit 11 reads 0, with no a priori framing event."""
    rng = np.random.default_rng(seed)
    scenario = Scenario("ap_reset")
    h = rayleigh(rng, 300.0)
    stale = apriori_random(rng, RESET_SHORT)
    first = apriori_random(rng)
    second = apriori_random(rng)
    scenario.apriori(apriori_symbol(*stale, 1, 0, last=False))
    scenario.sync(2)
    out = scenario.data(hm.DataBeats.symbol(received(rng, h, random_symbols(rng, hm.MOD_QPSK, N_STREAM), 16.0)[:RESET_SHORT],
                                            False, mark=True, ppdu=True))
    require_zero(scenario, out)
    scenario.channel(hm.ChannelBeats.channel_set(h, 16))
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_APRIORI)

    scenario.write(hm.A_IRQ_ENABLE, 0x3F)
    scenario.write(hm.A_GAIN, 0x0020)
    set_apriori(scenario, True, 0x1000)
    scenario.write_ru(all_streams(hm.MOD_QAM16))
    scenario.commit()
    scenario.apriori_done()
    scenario.arm()
    scenario.apriori(hm.AprioriBeats.concat([apriori_symbol(*first, 1, 0, last=False), apriori_symbol(*second, 1, 1)]),
                     wait=True)
    for number, stream in enumerate((first, second)):
        modulation, streams = tone_config(scenario, number == 0)
        x, _ = transmit(rng, modulation, streams)
        beats = hm.DataBeats.symbol(received(rng, h, x, 16.0), SKIPPED, mark=number == 0, ppdu=number == 0,
                                    ppdu_number=1, symbol_number=number)
        require_joined(scenario, scenario.data(beats), *stream)
    if scenario.model.counters[hm.C_APRIORI] or scenario.model.apriori_discarded != RESET_SHORT:
        raise hm.ModelError("ap_reset: the beats presented after the reset are not discarded without an event")
    scenario.read(hm.A_COUNT + 4 * hm.C_APRIORI)
    scenario.read(hm.A_IRQ_STATUS, 1 << hm.IRQ_APRIORI)
    scenario.drain()
    register_checks(scenario)
    return scenario


MISSING_FROM = tones_of(2400)


def ap_missing_tail(seed):
    """Three symbols with the enable on, the second without the a priori beats of its tones MISSING_FROM and
    up. Those tones take zero bytes and count one event, and the other tones and symbols take their own
    bytes."""
    rng = np.random.default_rng(seed)
    half = N_TONE // 2
    table = [
        hm.ru_entry(0, True, False, N_STREAM, (1, 2, 3, 4), (hm.MOD_QAM16,) * 4),
        hm.ru_entry(half, True, True, N_STREAM, (5, 6, 7, 8), (hm.MOD_QPSK, hm.MOD_QAM16) * 2),
    ]
    scenario = new_scenario("ap_missing_tail", table, AP_GAIN, apriori=0x4000)
    h = rayleigh(rng, 300.0)
    scenario.channel(hm.ChannelBeats.channel_set(h, AP_NV))
    values = [apriori_random(rng) for _ in range(3)]

    # TLAST only at the end of the PPDU's stream, and the third symbol's beats follow the cut stream at once,
    # so the tones without a beat find a later beat at the head
    streams = [apriori_symbol(llr, keep, 0, number, last=number == 2) for number, (llr, keep) in enumerate(values)]
    streams[1] = hm.AprioriBeats.concat([hm.AprioriBeats.select(streams[1], slice(0, MISSING_FROM)), streams[2]])
    streams[2] = None
    for number in range(3):
        out, _, _ = ap_symbol(scenario, rng, h, streams[number], AP_NOISE, wait=number == 0, pair=(0, number),
                              mark=number == 0, ppdu=number == 0)
        require_joined(scenario, out, *values[number], np.arange(MISSING_FROM if number == 1 else N_TONE))
        if number == 1:
            require_zero(scenario, out, np.arange(MISSING_FROM, N_TONE))
            counter_reads(scenario)
    if scenario.model.counters[hm.C_APRIORI] != 1:
        raise hm.ModelError("ap_missing_tail: the missing beats do not count exactly one a priori framing event")
    scenario.drain()
    register_checks(scenario)
    scenario.read(hm.A_IRQ_STATUS)
    scenario.write(hm.A_IRQ_STATUS, 1 << hm.IRQ_APRIORI)
    scenario.read(hm.A_IRQ_STATUS)
    scenario.check_irq()
    return scenario


TIMEOUT_TONES = 48
TIMEOUT_STOP = 20
TIMEOUT_AFTER = 2
TIMEOUT_DISCARDED = 24
TIMEOUT_LOOPS = 32


def ap_timeout(seed):
    """Beats presented after reset are discarded while STATUS bit 11 reads 1, and a CTRL write of COMMIT and
    AP_ARM while a commit is pending is refused whole. The AP_ARM write that follows once the beats are taken
    ends the flush. PPDU 0's stream then stops without TLAST after tone TIMEOUT_STOP - 1 of symbol 1, so tone
    TIMEOUT_STOP waits on an empty slice until the limit of AP_WAIT 1 (1,024 cycles), and the rest of symbol 1
    and TIMEOUT_AFTER more symbols take zero bytes, one event a symbol. While the port flushes, the rest of
    the cut stream and beats that carry the tags of PPDU 2 are taken and discarded, and PPDU 1 takes zero
    bytes. AP_ARM ends the flush again, and PPDU 2 joins its own stream with no wait limit. PPDU 3 has no a
    priori stream, and a stale replay of PPDU 2's symbol 0 loops TIMEOUT_LOOPS times while its start beat
    waits, so a head is dropped in most cycles of the wait. The start beat still times out, at the AP_WAIT of
    its pending commit (1). Every symbol is TIMEOUT_TONES long and ended by an early TLAST."""
    rng = np.random.default_rng(seed)
    table = all_streams(hm.MOD_QAM16)
    scenario = Scenario("ap_timeout")
    h = rayleigh(rng, 300.0)

    def short_symbol(ppdu_number, symbol_number, **flags):
        modulation, streams = tone_config(scenario, flags.get("mark", False) and flags.get("ppdu", False))
        x, _ = transmit(rng, modulation, streams)
        beats = hm.DataBeats.select(hm.DataBeats.symbol(received(rng, h, x, AP_NOISE), False, ppdu_number=ppdu_number,
                                                        symbol_number=symbol_number, **flags), slice(0, TIMEOUT_TONES))
        beats.last[-1] = True
        return beats

    def flag_reads():
        for address in (hm.A_STATUS, hm.A_IRQ_STATUS, hm.A_COUNT + 4 * hm.C_APRIORI, hm.A_LAST_COUNT + 4 * hm.C_APRIORI):
            scenario.read(address)

    def events(count):
        if scenario.model.counters[hm.C_APRIORI] != count:
            raise hm.ModelError(f"ap_timeout: counter 9 is {scenario.model.counters[hm.C_APRIORI]}, want {count}")

    def clear_flags():
        scenario.write(hm.A_IRQ_STATUS, 1 << hm.IRQ_APRIORI | 1 << hm.IRQ_AP_TIMEOUT)
        scenario.read(hm.A_IRQ_STATUS)

    # beats of PPDU 0's tags right after reset are discarded, and the AP_ARM write waits until they are taken
    junk = apriori_random(rng, TIMEOUT_DISCARDED)
    scenario.apriori(apriori_symbol(*junk, 0, 0, last=False))
    scenario.read(hm.A_STATUS)
    scenario.write(hm.A_IRQ_ENABLE, hm.IRQ_BITS)
    scenario.write(hm.A_GAIN, AP_GAIN)
    set_apriori(scenario, True, 0x4000, wait=1)
    scenario.write_ru(table)
    scenario.commit()
    if not scenario.write(hm.A_CTRL, hm.CTRL_COMMIT | hm.CTRL_AP_ARM):
        raise hm.ModelError("ap_timeout: COMMIT and AP_ARM taken while a commit is pending")
    scenario.read(hm.A_CTRL)
    scenario.apriori_done()
    scenario.arm()
    scenario.channel(hm.ChannelBeats.channel_set(h, AP_NV))

    # PPDU 0: the stream stops inside symbol 1 without TLAST
    values = [apriori_random(rng, TIMEOUT_TONES) for _ in range(2)]
    stream = [apriori_symbol(*values[0], 0, 0, last=False), apriori_symbol(*values[1], 0, 1, last=False)]
    scenario.apriori(hm.AprioriBeats.concat([stream[0], hm.AprioriBeats.select(stream[1], slice(0, TIMEOUT_STOP))]),
                     wait=True)
    out = scenario.data(short_symbol(0, 0, mark=True, ppdu=True))
    require_joined(scenario, out, *values[0])
    scenario.time_out()
    out = scenario.data(short_symbol(0, 1))
    require_joined(scenario, out, *values[1], np.arange(TIMEOUT_STOP))
    require_zero(scenario, out, np.arange(TIMEOUT_STOP, TIMEOUT_TONES))
    for number in range(TIMEOUT_AFTER):
        require_zero(scenario, scenario.data(short_symbol(0, 2 + number)))
    events(1 + TIMEOUT_AFTER)
    flag_reads()

    # while flushing: the rest of the cut stream and beats with PPDU 2's tags are discarded, and PPDU 1 takes
    # zero bytes with its enable set
    ahead = apriori_random(rng, TIMEOUT_TONES)
    scenario.apriori(hm.AprioriBeats.concat([hm.AprioriBeats.select(stream[1], slice(TIMEOUT_STOP, None)),
                                             apriori_symbol(*ahead, 2, 0, last=False)]), wait=True)
    require_zero(scenario, scenario.data(short_symbol(1, 0, mark=True, ppdu=True)))
    events(1)
    flag_reads()

    # armed again for PPDU 2, which joins its own stream
    set_apriori(scenario, True, 0x4000)
    scenario.write_ru(table)
    scenario.commit()
    scenario.apriori_done()
    scenario.arm()
    clear_flags()
    values = [apriori_random(rng, TIMEOUT_TONES) for _ in range(2)]
    scenario.apriori(hm.AprioriBeats.concat([apriori_symbol(*values[0], 2, 0, last=False),
                                             apriori_symbol(*values[1], 2, 1)]), wait=True)
    for number in range(2):
        out = scenario.data(short_symbol(2, number, mark=number == 0, ppdu=number == 0))
        require_joined(scenario, out, *values[number])
    events(0)
    scenario.drain()
    flag_reads()

    # PPDU 3 without a stream of its own while PPDU 2's symbol 0 is replayed in a loop
    set_apriori(scenario, True, 0x4000, wait=1)
    scenario.write_ru(table)
    scenario.commit()
    stale = apriori_symbol(*values[0], 2, 0, last=False)
    scenario.apriori(hm.AprioriBeats.concat([stale] * TIMEOUT_LOOPS), wait=True)
    scenario.time_out()
    require_zero(scenario, scenario.data(short_symbol(3, 0, mark=True, ppdu=True)))
    require_zero(scenario, scenario.data(short_symbol(3, 1)))
    events(2)
    if [limit for _, limit in scenario.model.timeouts] != [hm.wait_limit(1)] * 2:
        raise hm.ModelError(f"ap_timeout: time-outs {scenario.model.timeouts}")
    if scenario.model.apriori_discarded != TIMEOUT_DISCARDED + 2 * TIMEOUT_TONES - TIMEOUT_STOP:
        raise hm.ModelError("ap_timeout: the beats presented while flushing are not all discarded")
    scenario.drain()
    flag_reads()
    register_checks(scenario)
    scenario.read(hm.A_APRIORI)
    return scenario


SCENARIOS = {
    "qpsk_ppdu": qpsk_ppdu,
    "gain_change": gain_change,
    "reset": reset,
    "registers": registers,
    "framing": framing,
    "qam16": qam16,
    "qam64": qam64,
    "qam4096": qam4096,
    "far_point": far_point,
    "ru_switch": ru_switch,
    "identical_columns": identical_columns,
    "full_scale_columns": full_scale_columns,
    "min_noise": min_noise,
    "midamble_swap_frozen": midamble_swap_frozen,
    "commit_midamble": commit_midamble,
    "idle_tables": idle_tables,
    "noise_free_all": noise_free_all,
    "ppdu_boundary": ppdu_boundary,
    "deadline": deadline,
    "commit_in_apply": commit_in_apply,
    "framing_walk": framing_walk,
    "framing_random": framing_random,
    "short_sets_wait": short_sets_wait,
    "set_cut_running": set_cut_running,
    "start_inside_fresh": start_inside_fresh,
    "claim_meets_swap": claim_meets_swap,
    "next_set_held": next_set_held,
    "reduced_ppdu": reduced_ppdu,
    "random_mix": random_mix,
    "ap_zero": ap_zero,
    "ap_random": ap_random,
    "ap_strong": ap_strong,
    "ap_saturation": ap_saturation,
    "ap_enable_switch": ap_enable_switch,
    "ap_framing": ap_framing,
    "ap_late": ap_late,
    "ap_fullrate": ap_fullrate,
    "ap_reset": ap_reset,
    "ap_missing_tail": ap_missing_tail,
    "ap_timeout": ap_timeout,
}
