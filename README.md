# Hoyos-SD

Hoyos-SD is a 4x4 soft-output MIMO detector for the 320 MHz Wi-Fi 7 radio of
an access-point SoC. It takes one tone per clock at 533 MHz on ASAP7 and
combines a sorted MMSE QR of the channel, a K-best tree search with K = 16 over
eight real levels, and max-log LLR generation for BPSK to 4096-QAM on one to
four streams, with one fixed latency of 322 cycles.

```
 channel port -> hsd_ingress -> hsd_sqr -> hsd_chstore (bank written)
                                               |
 data port ---> hsd_ingress -------------> (bank read)
                     |                         |
                     |                    hsd_rotate
                     |                         |
                     |              hsd_tree: 8 x (hsd_enum -> hsd_kbest)
                     |                         |
                     +--> hsd_timing      hsd_llr -> hsd_egress -> LLR port
 APB port ----> hsd_regs (registers, RU tables, counters, interrupt)
```

## Features

- AXI4-Stream channel-estimate, data and LLR ports, APB4 registers, one
  interrupt
- sorted MMSE QR by complex Givens rotations, one tone per clock, 118 cycles
  deep
- ping-pong channel store in single-port macros, two records per word, with
  detection trailing the QR's writes after a swap
- K-best search with Schnorr-Euchner child lists in compact form and a
  pipelined 16-step merge per level
- max-log LLRs scaled by the noise variance and a gain register, 802.11
  per-axis Gray labels, clipping when no counter-hypothesis survives
- double-buffered 256-entry RU table, shadowed configuration committed at a
  PPDU start, per-PPDU counters, deadline timers

The specification is in `doc/` (reStructuredText). `doc/interface.rst` gives
the ports and registers, `doc/numerics.rst` the arithmetic, and
`doc/verification.rst` the test plan. The register header is
`sw/hsd_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | SystemVerilog RTL, file list `rtl/hsd.f` |
| `dv/tb/` | unit and top-level testbenches |
| `dv/model/` | bit-true NumPy reference model and floating-point references |
| `dv/models/` | simulation models of the SRAM macros |
| `dv/mutants/` | mutant table and scripts |
| `dv/gen/` | generators of the constant tables in `rtl/` |
| `doc/` | specification |
| `sw/` | register header |
| `tools/` | tool-specific make include, see `tools/README.rst` |

## Running

The test command is

    make lint test elab coverage mutants

It needs Verilator, slang, Verible, Python 3 with NumPy, and the simulator
and synthesis tools listed in `tools/README.rst`. `.ci/run` installs the
Python packages and runs the same command. `make mutants` plants each row
of `dv/mutants/table.tsv` (deliberate test bugs) in a copy of `rtl/` and runs
the named test against it. `make accuracy` runs the detection accuracy
measurement on the reference model.

## Measured results

| figure | result | requirement | make target |
| --- | --- | --- | --- |
| latency, every tone of every top-level phase | 322 cycles (one value) | one value, at most 400 | `test` (top) |
| 4,096-tone 4x4 symbols with TREADY high | 4,096 + 322 cycles | 4,096 + L | `test` (top) |
| QR depth, every tone | 118 cycles | at most 300 | `test` (sqr) |
| QR accuracy, R against NumPy on the same column order, 1,018 channels with condition number up to 100 | worst -74.4 dB, mean -82.7 dB | below -50 dB | `test` (sqr) |
| data stall after a swap to a set in progress, behind a 300-cycle QR | 303 cycles | about the QR depth | `test` (chstore) |
| 16-QAM BER at 21.92 dB, where exhaustive max-log gives 9.91e-4 | 1.18e-3 | at most 1.6e-3 | `accuracy` |
| 64-QAM BER at 28.96 dB against float K-best 9.96e-4 | 1.00e-3 | within 10 percent | `accuracy` |
| 1024-QAM BER at 42.37 dB against float K-best 9.86e-4 | 9.73e-4 | within 10 percent | `accuracy` |

The accuracy figures come from the bit-true model over 20,000 tones each. The
RTL matches the model bit for bit on every top-level scenario, but the
20,000-tone accuracy runs have not been made through the RTL.

Of the 30 mutants, 28 are caught by their tests and two survive as waived,
each with its reason in the table (`mutants`). Line and branch coverage of
the RTL over all Verilator runs is 99.9 and 98.7 percent after the exclusions
in `dv/coverage/exclusions.txt`, and 97.1 and 97.5 percent before them
(`coverage`).

## Known issues

- Synthesis of the full build (`make synth`), layout of the reduced build
  (`make pnr`), the formal proofs and their SVA runs, and the netlist checks
  are not built yet.
- No test reaches the saturation branches of the QR's roundings
  (`hsd_sqr_round`, `hsd_sqr_merge`), the distance clamps of the enumerator
  or the positive saturation of the derotated sample, and none shows them
  unreachable. Two cover points of the top-level testbench (a swap refusing a
  channel beat, a data beat held by the channel port) and two RTL cover
  properties (a one-beat channel set, the walk reaching entry 255) are not
  hit.
- The RU walk can give wrong RU fields to the tones of a symbol cut short by
  framing errors when two PPDU starts that both apply a commit arrive within
  two beats, or when a table whose entry 1 starts at tone 0 is followed by
  another PPDU start within about three beats. An assertion in the walk fires
  in the second case.
- A marked symbol waits for the set in the other bank, and each new first
  beat of a channel set replaces that set, so channel sets shorter than the
  QR depth sent back to back can hold the data port indefinitely.
- The path from the data port's TUSER through the data TREADY to the channel
  TREADY is combinational, as the specification requires, and has not been
  timed.
- The tree holds about 0.77 million flip-flops at the earlier widths by the
  designers' synthesis estimate, more than the 0.5 million planned.
- The reciprocal square root in the rotate unit repeats the QR's unit with a
  freeze enable added.
