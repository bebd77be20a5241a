import argparse
import sys
from pathlib import Path

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import numpy as np

from dv.model import hsd_model as hm
from dv.model import qr as qr_unit
from dv.model.pkg import (AP_TUSER_W, CH_TDATA_W, DATA_TDATA_W, DATA_TUSER_W, LANE_LLR, LLR_TDATA_W, LLR_TUSER_W,
                          N_STREAM, TONE_W)

LLR_BYTES = N_STREAM * LANE_LLR
AP_TDATA_W = LLR_TDATA_W


# idle cycles after which every record of the channel beats before them is written
SETTLE_CYCLES = qr_unit.SQR_DEPTH + 32


def hex_width(bits):
    return (bits + 3) // 4


class Scenario:
    """Drives the model and records what a testbench needs to replay it."""

    def __init__(self, name, k_best=hm.K_BEST):
        self.name = name
        self.model = hm.Block(k_best)
        self.commands = []
        self.channel_beats = []
        self.data_beats = []
        self.apriori_beats = []
        self.llr_beats = []
        self.sent_bits = []
        self.pending_channel = None

    # apb
    def write(self, address, data, strobe=0xF):
        error = self.model.write(address, data, strobe)
        self.commands.append(f"write {address:03x} {data & 0xFFFFFFFF:08x} {strobe:x} {int(error)}")
        return error

    def read(self, address, mask=0xFFFFFFFF):
        """mask: bits the caller expects to be exact at this point. The testbench supplies the timing bits
        under that mask, the model the rest."""
        data, error = self.model.read(address)
        timing = hm.timing_bits(address) & mask
        mask = self.model.read_mask(address) & mask if data is not None else 0
        self.commands.append(f"read {address:03x} {(data or 0) & mask:08x} {mask:08x} {int(error)} {int(timing != 0)}")
        return data, error

    def write_ru(self, entries):
        for n, value in enumerate(entries):
            self.write(hm.A_RU_WINDOW + 8 * n, value & 0xFFFFFFFF)
            self.write(hm.A_RU_WINDOW + 8 * n + 4, value >> 32)

    def commit(self):
        self.write(hm.A_CTRL, hm.CTRL_COMMIT)

    def arm(self):
        """An AP_ARM write between two STATUS reads. The a priori source is stopped, so the flush ends in the
        cycle of the write and the second read shows bit 11 clear."""
        self.read(hm.A_STATUS)
        self.write(hm.A_CTRL, hm.CTRL_AP_ARM)
        self.read(hm.A_STATUS)

    # streams
    def channel(self, beats, pending=False):
        """pending: the beats take effect in the model only at the next data command, after its first beat."""
        if pending:
            self.pending_channel = beats
        else:
            self.model.channel(beats)
        self.channel_beats.append(beats)
        self.commands.append(f"channel {len(beats)}")

    def apriori(self, beats, gap=0, wait=False):
        """A priori beats, given to the model ahead of the data that take them. The testbench presents them as
        soon as the a priori stream allows, or with wait only once every beat of the commands before is
        accepted, and then after gap idle cycles, so that a late stream holds the data port."""
        self.model.apriori(beats, wait)
        self.apriori_beats.append(beats)
        self.commands.append(f"apriori {len(beats)} {gap} {int(wait)}")

    def apriori_done(self):
        """The next command waits until every a priori beat given so far is taken, as the AP_ARM write must after
        beats given while the port flushes."""
        self.model.apriori_settled()
        self.commands.append("apriori_done")

    def time_out(self):
        """The next data beat that would wait on an empty slice that does not decide it times out."""
        self.model.time_out()

    def data(self, beats, sent=None):
        """sent: transmitted label bits (beats, N_STREAM, LANE_LLR) of a symbol whose beats all leave as LLR beats."""
        if self.pending_channel is not None:
            head = self.model.data(hm.DataBeats.select(beats, slice(0, 1)))
            self.model.channel(self.pending_channel)
            self.pending_channel = None
            out = hm.LlrBeats.concat([head, self.model.data(hm.DataBeats.select(beats, slice(1, None)))])
        else:
            out = self.model.data(beats)
        self.data_beats.append(beats)
        self.llr_beats.append(out)
        self.sent_bits.append(sent if sent is None or len(sent) == len(out) else None)
        self.commands.append(f"data {len(beats)}")
        return out

    def sync(self, count):
        """The first items of the next count commands meet in one cycle."""
        self.commands.append(f"sync {count}")

    def meet(self, count):
        """As sync, but the data beat among them may wait for TREADY."""
        self.commands.append(f"meet {count}")

    def drain(self):
        self.commands.append("drain")

    def check_irq(self):
        """The level from the model's flags, and the enables that the testbench applies to its own."""
        self.commands.append(f"irq {int(self.model.irq)} {self.model.irq_enable:02x}")

    def settle(self, cycles):
        """The next register access waits this many cycles after the stream commands before it."""
        self.commands.append(f"settle {cycles}")

    def idle(self, cycles):
        self.commands.append(f"idle {cycles}")
        if cycles >= SETTLE_CYCLES:
            self.model.settle()

    def outputs(self):
        return hm.LlrBeats.concat(self.llr_beats)

    # files
    def beat_lines(self):
        """Lines of ch_beats.hex, data_beats.hex (TUSER, TLAST and TDATA in hex) and ap_beats.hex (TUSER with the
        tag, TLAST, TKEEP and TDATA in hex)."""
        ch_width, data_width, data_tuser_width = hex_width(CH_TDATA_W), hex_width(DATA_TDATA_W), hex_width(DATA_TUSER_W)
        ap_width, keep_width, ap_tuser_width = hex_width(AP_TDATA_W), hex_width(LLR_BYTES), hex_width(AP_TUSER_W)
        ch_lines = [f"{beats.tuser(n):x} {int(beats.last[n]):x} {beats.tdata(n):0{ch_width}x}"
                    for beats in self.channel_beats for n in range(len(beats))]
        data_lines = [f"{beats.tuser(n):0{data_tuser_width}x} {int(beats.last[n]):x} {beats.tdata(n):0{data_width}x}"
                      for beats in self.data_beats for n in range(len(beats))]
        ap_lines = [f"{beats.tuser(n):0{ap_tuser_width}x} {int(beats.last[n]):x} {beats.tkeep(n):0{keep_width}x} "
                    f"{beats.tdata(n):0{ap_width}x}"
                    for beats in self.apriori_beats for n in range(len(beats))]
        return ch_lines, data_lines, ap_lines

    def write_files(self, folder, beats=True, signs=True):
        """beats and signs: write the beat files and sent_bits.hex, which a caller that takes the beats from
        beat_lines() or checks no signs leaves out."""
        if self.model.expect_time_out:
            raise hm.ModelError(f"{self.name}: the scenario expects a time-out that no data beat takes")
        left = self.model.apriori_left()
        if left:
            raise hm.ModelError(f"{self.name}: {left} a priori beats are never taken, so the a priori source would wait forever")
        folder = Path(folder) / self.name
        folder.mkdir(parents=True, exist_ok=True)
        if beats:
            ch_lines, data_lines, ap_lines = self.beat_lines()
            (folder / "ch_beats.hex").write_text("".join(f"{line}\n" for line in ch_lines))
            (folder / "data_beats.hex").write_text("".join(f"{line}\n" for line in data_lines))
            (folder / "ap_beats.hex").write_text("".join(f"{line}\n" for line in ap_lines))
        with open(folder / "llr_expected.hex", "w") as stream:
            for beats in self.llr_beats:
                # byte LANE_LLR * t + j of tdata is llr[t, j], so the hex text is the byte row reversed
                data = (beats.llr.reshape(len(beats), LLR_BYTES) & 0xFF).astype(np.uint8)[:, ::-1]
                keep = np.packbits(beats.keep.reshape(len(beats), LLR_BYTES)[:, ::-1], axis=1)
                for n in range(len(beats)):
                    stream.write(
                        f"{data[n].tobytes().hex()} {keep[n].tobytes().hex()} "
                        f"{beats.tuser(n):0{hex_width(LLR_TUSER_W)}x} {int(beats.last[n]):x} "
                        f"{int(beats.tuser_mask[n]):0{hex_width(LLR_TUSER_W)}x}\n"
                    )
        (folder / "apb.txt").write_text("\n".join(self.commands + ["end"]) + "\n")
        (folder / "waits.txt").write_text("".join(f"{value}\n" for value in self.model.beat_needs))
        (folder / "ap_waits.txt").write_text("".join(f"{value}\n" for value in self.model.apriori_port_needs()))
        (folder / "ap_timeouts.txt").write_text("".join(f"{beat} {limit}\n" for beat, limit in self.model.timeouts))
        (folder / "deadlines.txt").write_text("".join(f"{value}\n" for value in self.model.symbol_deadlines))
        if signs and self.sent_bits and all(bits is not None for bits in self.sent_bits):
            with open(folder / "sent_bits.hex", "w") as stream:
                for bits in self.sent_bits:
                    weights = np.left_shift(np.int64(1), np.arange(LLR_BYTES, dtype=np.int64)).astype(object)
                    for row in bits.reshape(len(bits), LLR_BYTES).astype(object):
                        stream.write(f"{int((row * weights).sum()):0{hex_width(LLR_BYTES)}x}\n")
        return folder


def read_llr_file(path):
    """Beats of an llr_expected.hex or of a captured output file of the same format."""
    rows = []
    for line in Path(path).read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        rows.append([int(value, 16) for value in fields[:4]])
    return rows


def unpack_llr(tdata):
    values = np.zeros((N_STREAM, LANE_LLR), dtype=np.int64)
    for t in range(N_STREAM):
        for j in range(LANE_LLR):
            byte = (tdata >> (8 * (LANE_LLR * t + j))) & 0xFF
            values[t, j] = byte - 256 if byte >= 128 else byte
    return values


def compare_files(expected_path, actual_path, limit=10):
    """Beat-by-beat comparison under the expected file's TUSER mask. Returns a list of short cases."""
    expected = [line.split() for line in Path(expected_path).read_text().split("\n") if line.strip()]
    actual = read_llr_file(actual_path)
    cases = []
    if len(expected) != len(actual):
        cases.append(f"beat count {len(actual)}, expected {len(expected)}")
    for n, (want, got) in enumerate(zip(expected, actual)):
        tdata, tkeep, tuser, tlast, mask = (int(v, 16) for v in want)
        if (tdata, tkeep, tuser & mask, tlast) != (got[0], got[1], got[2] & mask, got[3]):
            cases.append(f"beat {n}: tone {tuser & ((1 << TONE_W) - 1)}, tdata/tkeep/tuser/tlast differ")
            if len(cases) >= limit:
                break
    return cases


def main(argv=None):
    from dv.model import scenarios

    parser = argparse.ArgumentParser(description="write test vectors of the reference model")
    parser.add_argument("--out", default="build/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("names", nargs="*", help="scenarios (default all)")
    args = parser.parse_args(argv)
    names = args.names or list(scenarios.SCENARIOS)
    for name in names:
        scenario = scenarios.SCENARIOS[name](args.seed)
        folder = scenario.write_files(args.out)
        print(f"{name}: {sum(len(b) for b in scenario.data_beats)} data beats, {sum(len(b) for b in scenario.llr_beats)} LLR beats -> {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
