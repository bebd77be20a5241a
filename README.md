# Hoyos-SD

Hoyos-SD is a 4x4 soft-output MIMO detector for the 320 MHz Wi-Fi 7 radio of
an access-point SoC. It takes one tone per clock at 533 MHz on ASAP7 and
combines a sorted MMSE QR of the channel, a K-best tree search with K = 16 over
eight real levels, and max-log LLR generation for BPSK to 4096-QAM on one to
four streams, with one fixed latency of 322 cycles.

```
 channel port -> hsd_ingress -> hsd_sqr -> hsd_chstore (bank written)
 (register slice)                              |
 data port ---> hsd_ingress -------------> hsd_chstore (bank read)
                     |                         |
                     |                    hsd_rotate
                     |                         |
                     |              hsd_tree: 8 x (hsd_enum -> hsd_kbest)
                     |                         |
                     +--> hsd_timing      hsd_llr -> hsd_egress -> LLR port
 APB port ----> hsd_regs (registers, RU tables, counters, interrupt)
```

## Features

- AXI4-Stream channel-estimate, data and LLR ports whose TREADY and TVALID
  outputs come from registers, APB4 registers, one interrupt
- sorted MMSE QR by complex Givens rotations, one tone per clock, 118 cycles
  deep
- ping-pong channel store in single-port macros, two records per word, with
  detection trailing the QR's writes after a swap and a bounded data wait
- K-best search with Schnorr-Euchner child lists in compact form and a
  pipelined 16-step merge per level
- max-log LLRs scaled by the noise variance and a gain register, 802.11
  per-axis Gray labels, clipping when no counter-hypothesis survives
- double-buffered 256-entry RU table, shadowed configuration committed at a
  PPDU start, per-PPDU counters, deadline timers

The specification is in `doc/` (reStructuredText). `doc/interface.rst` gives
the ports and registers, `doc/numerics.rst` the arithmetic, and
`doc/verification.rst` the test plan and the formal proofs. The register
header is `sw/hsd_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | SystemVerilog RTL, file lists `rtl/hsd.f` (shipped build) and `rtl/hsd_reduced.f` (layout build) |
| `dv/tb/` | unit and top-level testbenches |
| `dv/formal/` | proof harnesses and their SymbiYosys files |
| `dv/model/` | bit-true NumPy reference model and floating-point references |
| `dv/models/` | simulation models of the SRAM macros |
| `dv/mutants/` | mutant table and scripts |
| `dv/gen/` | generators of the constant tables in `rtl/` |
| `doc/` | specification |
| `syn/` | timing constraints and the layout settings |
| `sw/` | register header |
| `tools/` | tool-specific make include and scripts, see `tools/README.rst` |

## Running

The test command is

    make lint test elab coverage formal mutants

It needs Verilator, slang, Verible, SymbiYosys with its solvers, Python 3
with NumPy, and the simulator and synthesis tools listed in
`tools/README.rst`. `.ci/run` installs the Python packages and runs the same
command. `make mutants` plants each row of `dv/mutants/table.tsv` (deliberate
test bugs) in a copy of `rtl/` and runs the named test against it.

Three targets run outside CI. `make accuracy` runs 20,000 tones per
constellation through the RTL in Verilator and compares every LLR beat with
the model bit for bit (about 15 minutes, most of it the model's SNR search).
`make synth` synthesizes the shipped build, or one unit with
`SYNTH_TOP=NAME`. `make pnr` places and routes the reduced build (2 receive
chains, 2 streams, K = 4, 256 tones, up to 16-QAM), which the package selects
with `HSD_REDUCED_BUILD`, because the shipped build is far above the size the
layout flow takes in one piece.

## Measured results

| figure | result | requirement | make target |
| --- | --- | --- | --- |
| latency, every tone of every top-level phase | 322 cycles (one value) | one value, at most 400 | `test` (top) |
| 4,096-tone 4x4 symbols with TREADY high | 4,096 + 322 cycles | 4,096 + L | `test` (top) |
| QR depth, every tone | 118 cycles | at most 300 | `test` (sqr) |
| QR accuracy, R against NumPy on the same column order, 1,018 channels with condition number up to 100 | worst -74.4 dB, mean -82.7 dB | below -50 dB | `test` (sqr) |
| data wait behind a channel set, QR depth D | worst D + 4 at D = 41 and 301, bound W = D + 8 | about the QR depth | `test` (chstore) |
| 16-QAM BER at 21.92 dB, where exhaustive max-log gives 9.91e-4 | RTL 1.178e-3 (model 1.178e-3) | at most 1.6e-3 | `accuracy` |
| 64-QAM BER at 28.96 dB against float K-best 9.96e-4 | RTL 1.004e-3 (model 1.004e-3) | within 10 percent | `accuracy` |
| 1024-QAM BER at 42.37 dB against float K-best 9.86e-4 | RTL 9.725e-4 (model 9.725e-4) | within 10 percent | `accuracy` |
| full build at the ASAP7 slow corner, 1,876 ps | worst setup slack +76 ps by the synthesis layout estimate | 533 MHz | `synth` |
| full build size | 5.53 million cells, 1.16 million flip-flops, 1.08 mm2 with 82 + 4 macros | about 1.2 million flip-flops planned | `synth` |
| paths from an input port to an output port | APB only (PADDR to PSLVERR, PENABLE to PREADY), besides the reset gate | stream outputs from registers | `synth` |
| layout of the reduced build at 533 MHz, slow and fast corners | setup +32.0 and +635.8 ps, hold +39.1 and +14.6 ps, no router DRC violation, no unrouted net, 454,828 cells on 455 x 455 um | no negative slack, no violation | `pnr` (layout step, see known issues) |

The accuracy figures come from the RTL run over 20,000 tones each, with the
model's beside them, and every LLR beat of those runs matched the model.

Flip-flops of the full build by unit (`synth`):

| unit | flip-flops |
| --- | --- |
| hsd_tree (8 levels of hsd_enum and hsd_kbest, and the level delay lines) | 913,443 |
| hsd_sqr | 171,281 |
| hsd_timing | 24,229 |
| hsd_llr | 19,953 |
| hsd_rotate | 18,519 |
| hsd_chstore | 8,814 |
| hsd_egress | 3,072 |
| hsd_ingress | 2,382 |
| hsd_regs | 919 |

Line and branch coverage of the RTL over all Verilator runs is 99.5 and
100.0 percent after the exclusions in `dv/coverage/exclusions.txt`, each with
its reason, and 92.5 and 97.5 percent per instance before them. Every cover
point of the testbenches (63) and of the RTL (21) is hit (`coverage`).
Of the 30 mutants in `dv/mutants/table.tsv` (deliberate test bugs), 28 are
caught by their tests and two survive as waived, each with its reason in the
table. Six rows whose lines were rewritten left the table, and six more were
drawn in their place (`mutants`).

`make formal` proves four properties with SymbiYosys, each also written as a
concurrent assertion that the simulations run (see *Verification*, *Formal
proofs*):

| proof | configuration | depth | run time |
| --- | --- | --- | --- |
| K-selection returns exactly the K least children, in order | hsd_kbest, K = 4 | bounded, 23 cycles | 37 s |
| every child list comes out complete and in non-decreasing distance | hsd_enum with hsd_list_advance, 2 streams, K = 4, PAM 4 | bounded, 19 cycles | 510 s |
| every accepted tone leaves exactly L non-stall cycles later, in order, under any stall pattern | hsd_timing and hsd_egress, shipped freeze delay and FIFO, segments of 2 stages | unbounded | 8 s |
| a tone gets the whole record of its bank's current set | hsd_chstore, 4 tones | unbounded | 18 s |

## Known issues

- The equivalence check of the routed reduced netlist has given no answer
  (one run ended undecided after 33 minutes, a second was stopped), so
  `make pnr` fails, and release 1.0 is not stated.
- The layout figures were measured on the reduced build before the record
  change, the registered port readiness and the RU walk change were merged;
  `make pnr` has not been rerun on this version.
- The reference model supports the shipped sizes only (26 of its 37
  self-tests fail with `HSD_REDUCED_BUILD=1`), so the synthesized reduced
  netlist runs only the register scenario and the reset check, and no
  detection test.
- At the reduced sizes, `hsd_rotate_setup` indexes the per-stream
  modulation with the 2-bit permutation width, which can point past the two
  streams, and Verilator reports two width warnings in `hsd_llr` (reduced
  build only).
- The channel store's macro enables and addresses are each driven by one
  register (41 macros a bank). Synthesis meets the clock by its layout
  estimate, which buffers them, but with ideal wires the path misses by
  2,673 ps, and the full build has no layout. Register copies per group of
  macros would remove the risk.
- The tree holds 0.91 million flip-flops against the 0.5 million planned
  (the QR holds 0.17 million against 0.5 million, and the total of 1.16
  million is within the 1.2 million planned).
- The K-selection and enumerator proofs are bounded (23 and 19 cycles) over
  narrowed value ranges, the latency proof runs on two-stage segments (L = 14)
  with the valid lines inside the rotate, tree and LLR units taken equal to the
  tag line, and the channel-store proof covers the store's ports only, at 4
  tones. The data wait bound W is measured, not proved.
- The top-level wait check cannot exclude cycles in which two record pairs
  wait to be written, since they are not visible at the ports. A channel
  source that pauses inside a set delays the data beats that need that set,
  so W holds while the set arrives at one beat per cycle.
- `make accuracy` takes about 15 minutes and does not run in CI.
- `.ci/run` took 42 minutes on this machine, above the half-hour aim, most
  of it the coverage rebuild of every testbench and the enumerator proof.
- Verilator 5.052 never counts the taken side of an `if` whose body is a
  `return`, so both clamps of the enumerator's distance saturation are
  reached by the enum testbench but excluded from branch coverage with that
  reason. The saturation of the derotated sample is unreachable for any tone
  and excluded with its bound.
- The enumerator's interference sum adds four products in one stage (one
  carry chain after carry-save reduction) before the stage that adds the two
  halves, which meets the clock but reads the rule of one wide add per stage
  loosely.
- The merge step meets the clock alone only when synthesis keeps margin (the
  synthesis target builds for 92 percent of the period). Its list advance
  (a 41-bit add and the placement) is now the limiting path of a merge step.
