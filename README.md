# Hoyos-SD

Hoyos-SD is a 4x4 soft-output MIMO detector for the 320 MHz Wi-Fi 7 radio of
an access-point SoC. It takes one tone per clock at 533 MHz on ASAP7 and
combines a sorted MMSE QR of the channel, a K-best tree search with K = 16 over
eight real levels, and max-log LLR generation for BPSK to 4096-QAM on one to
four streams, with one fixed latency.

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
- sorted MMSE QR by complex Givens rotations, one tone per clock
- ping-pong channel store in single-port macros, detection trailing the QR's
  writes after a swap
- K-best search with Schnorr-Euchner child lists and a pipelined 16-step merge
- max-log LLRs scaled by the noise variance, 802.11 per-axis Gray labels
- double-buffered 256-entry RU table, shadowed configuration, per-PPDU
  counters

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for
the ports and registers, `doc/numerics.rst` for the arithmetic. The register
header is `sw/hsd_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | SystemVerilog RTL, file list `rtl/hsd.f` |
| `dv/` | testbenches, macro models, NumPy reference model, mutant table |
| `doc/` | specification |
| `sw/` | register header |
| `tools/` | tool-specific make include and scripts, see `tools/README.rst` |

## Running

The test command is

    make lint test elab

which needs Verilator, slang, Verible, Python 3 with NumPy, and the tools
listed in `tools/README.rst`. `.ci/run` installs the Python packages and runs
the same command.

## Measured results

No result is claimed yet.

## Known issues

- The design is being built. Units not listed in `rtl/hsd.f` do not exist yet.
