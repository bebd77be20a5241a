# Hoyos-SD

Hoyos-SD is a soft-output MIMO detector for the 320 MHz Wi-Fi 7 radio of an
access-point SoC. It takes one tone per clock at 533 MHz on ASAP7 and
combines a sorted MMSE QR of the channel, a K-best tree search with K = 16
over eight real levels, and max-log LLR generation for BPSK to 4096-QAM on
one to four streams, with one fixed latency of 361 cycles. An a priori input
takes the decoder's LLRs of the same bits for iterative detection and
decoding, and the LLR port then carries extrinsic LLRs. Two builds of the
same RTL ship, the 4-chain build (`rtl/hsd.f`) and the 8-chain build, whose
eight receive chains carry up to four streams (`rtl/hsd_rx8.f`). Software
tells them apart by the CHAINS field of the LATENCY register.

```
 channel port -> hsd_ingress -> hsd_sqr -> hsd_chstore (bank written)
 (register slice)                              |
 data port ---> hsd_ingress -------------> hsd_chstore (bank read)
 a priori port ->    |  |                      |
                     |  +--> a priori buffer --------------+
                     |                         |           |
                     |                    hsd_rotate       |
                     |                         |           |
                     |              hsd_tree: 8 x (hsd_enum -> hsd_kbest)
                     |                         |           |
                     +--> hsd_timing      hsd_llr <--------+
                                               |
                                          hsd_egress -> LLR port
 APB port ----> hsd_regs (registers, RU tables, counters, interrupt)

 4-chain build: 16 coefficients and 4 samples a tone, 8 x 4 extended channel
 8-chain build: 32 coefficients and 8 samples a tone, 12 x 4 extended channel
```

## Features

- AXI4-Stream channel-estimate, data, a priori and LLR ports whose TREADY and TVALID outputs come from registers, APB4 registers and one interrupt
- sorted MMSE QR by complex Givens rotations at one tone per clock, 122 cycles deep at four chains and 134 at eight
- ping-pong channel store in single-port macros with two records per word, where detection trails the QR's writes after a swap with a bounded data wait
- K-best search with Schnorr-Euchner child lists in compact form and a pipelined 16-step merge per level
- max-log LLRs scaled by the noise variance and a gain register, with 802.11 per-axis Gray labels and clipping when no counter-hypothesis survives
- double-buffered 256-entry RU table, shadowed configuration committed at a PPDU start, per-PPDU counters and deadline timers
- a priori LLRs joined with the data beats by equal PPDU, symbol and tone tags, added as a penalty per bit to a 50-bit path metric, with the nearest symbol as a third ray of every child list, extrinsic LLRs formed before scaling, a framing flag and counter, and a 512-slot buffer of register-file macros
- an optional a priori wait limit, after which the port flushes until software arms it again with AP_ARM
- one RTL for the 4-chain and 8-chain builds, with the same LLR port, tree and latency, selected by the package (`HSD_RX8_BUILD`), and a reduced build for layout (`HSD_REDUCED_BUILD`)

The specification is in `doc/` (reStructuredText). `doc/interface.rst` gives
the ports and registers, `doc/numerics.rst` the arithmetic, and
`doc/verification.rst` the test plan, the formal proofs and the known issues.
The register header is `sw/hsd_regs.h`. Testbenches, proof harnesses, the
model, the mutant table and the coverage exclusions are in `dv/`, the timing
constraints and layout settings in `syn/`, and the make include and scripts
of the design tools in `tools/` (see `tools/README.rst`).

## Running

The test command is

    make lint test elab coverage formal mutants

It needs Verilator, slang, Verible, SymbiYosys with its solvers, Python 3
with NumPy, and the simulator and synthesis tools that `tools/README.rst`
lists with their versions. `.ci/run` installs the Python packages on a clean
clone and runs the same targets, with `make formal` beside the others.
`make test` runs every unit testbench, the model's self-tests and the
top-level groups `top`, `top_walk`, `top_ingress`, `top_rx8` and
`top_reduced` in Verilator and in the four-state simulator, and `make
coverage` reads the same runs. Lint and elaboration check all three builds.
`make mutants` plants each row of `dv/mutants/table.tsv` in a copy of `rtl/`
and runs the named test's four-state run against it. *Verification*,
*Running* gives the scenarios of each group.

These targets run outside CI:

| target | run |
| --- | --- |
| `make accuracy` | 20,000 tones a case through the RTL in Verilator against the model bit for bit, on the 4-chain build or with `ACCURACY_BUILD=rx8` on the 8-chain build, about 20 minutes a build |
| `make synth` | synthesis of the whole 4-chain and 8-chain builds at full size, one run each, with the tree's enumerator and merge units built apart, because a flat run does not fit the machine's memory |
| `make synth-split`, `make synth-rx8` | synthesis of either build as three jobs (the QR, the tree, and the rest of the top with both as boxes) |
| `make synth SYNTH_TOP=NAME` | synthesis of one unit |
| `make pnr` | layout of the reduced build (2 receive chains, 2 streams, K = 4, 256 tones, up to 16-QAM, the same for both shipped builds), because a shipped build is far above the size that the layout flow takes in one piece, then equivalence of the routed netlist and the synthesized netlist run from X in the four-state simulator |
| `make formal FORMAL_PROOFS=enum:order` | the enumerator order proof |

## Release

Release 1.1, the last release, is the 4-chain build of release 1.0 with the
8-chain build beside it.
This version adds the a priori LLR input to both builds and is not a release.

## Measured results

The figures of `make test` come from the top-level and unit runs of this
RTL, and the CI figures from a clean-clone `.ci/run` of this RTL on eight
cores.

| figure | build | result | requirement | make target |
| --- | --- | --- | --- | --- |
| latency, every tone of every top-level phase, a priori enabled or not | 4-chain and 8-chain | 361 cycles from the later input beat, on 422,075 and 234,206 tones in Verilator and 90,772 and 73,346 in the four-state simulator | one value, at most 400 | `test` (top, top_rx8) |
| 4,096-tone symbols with TREADY high, 4096-QAM among them | 4-chain and 8-chain | 4,096 + 361 cycles, 48 and 29 symbols | 4,096 + L | `test` (top, top_rx8) |
| three back-to-back 4,096-tone 4096-QAM symbols with a priori information, the a priori stream ahead, TREADY held high | 4-chain and 8-chain | 12,649 cycles (3 x 4,096 + 361), data TREADY never low, no start beat refused | n x 4,096 + L | `test` (top, top_rx8, `ap_fullrate`) |
| LLR beats of the a priori scenarios against the model | 4-chain and 8-chain | bit for bit, 0 failed checks | model matches RTL | `test` (top, top_rx8) |
| a priori enabled with every byte 0 against a priori disabled | 4-chain and 8-chain | equal on every beat of `ap_zero` | equal | `test` (top, top_rx8) |
| QR depth, and full refresh of 4,096 tones in consecutive cycles | 4-chain and 8-chain | 122 and 134 cycles, refresh in 4,218 and 4,230 cycles | refresh in 4,096 + QR depth | `test` (sqr, sqr_rx8) |
| QR accuracy against NumPy, 1,000 random channels with condition number up to 100 and 21 corner cases | 4-chain and 8-chain | worst -74.4 and -73.9 dB, mean -82.7 and -84.2 dB | below -50 dB | `test` (sqr, sqr_rx8) |
| two identical full-scale columns (every coefficient -2048 - 2048j) | 4-chain and 8-chain | no QR overflow, no saturation counted | no overflow on legal input | `test` (sqr, sqr_rx8, top, top_rx8) |
| data wait behind a channel set, QR depth D | 4-chain | at most D + 4 at D = 41 and 301 | W = D + 9 | `test` (chstore) |
| reduced build against the model at its own sizes | reduced | pass, latency 201 | pass | `test` (top_reduced, regs_reduced, model_reduced) |
| line and branch coverage of the RTL, after the exclusions in `dv/coverage/exclusions.txt` | all three | 99.3 and 97.7 percent, all 94 RTL and 81 testbench cover points hit | 90 percent, every cover point | `coverage` |
| mutant rows of `dv/mutants/table.tsv` | all three | 47 rows, 46 caught, one waived with its reason | at most two waived | `mutants` |
| CI wall time, clean clone, empty HOME | all three | 26 min 33 s on eight cores shared with a layout run, passed; no run pinned to two cores | 75 min target, 120 min limit, on two cores | `.ci/run` |

`make formal` proves four properties, each also a concurrent assertion that
the simulations run (see *Verification*, *Formal proofs*). The proofs read
the 4-chain package. The channel-store proof also passed on the 8-chain
package (35 s, `make formal FORMAL_DEFINES=HSD_RX8_BUILD`). The run times
were measured beside other work.

| proof | configuration | depth | run time | make target |
| --- | --- | --- | --- | --- |
| K-selection: each step emits the least current head, no child lost or repeated, and with sorted lists the survivors are the K least | hsd_kbest, K = 4, small a priori weights | bounded, 24 cycles | 299 s | `formal` |
| every child list gives each child once, in non-decreasing order without a priori information | hsd_enum, 2 streams, K = 4, PAM 4, free a priori bytes | bounded, 22 cycles | 296 s | `formal` |
| the head and next child of every list are each the least open front | hsd_enum as above | bounded, 22 cycles | 524 s | `formal FORMAL_PROOFS=enum:order` |
| every tone that leaves the data slice is presented exactly L - 1 non-stall cycles later, in order | hsd_timing and hsd_egress, segments of 2 stages | unbounded | 7 s | `formal` |
| a tone gets the whole record of its bank's current set | hsd_chstore, 4 tones | unbounded | 21 s | `formal` |

The 4-chain figures below were measured on this RTL, where every LLR beat
of the five cases (20,480 each) matched the model. The three cases without a
priori information passed, and the two a priori cases met their bit error
targets but failed the accuracy testbench's latency check (see *Known
issues*). The 8-chain figures come from the RTL before the data slice,
because the 8-chain run on this RTL gave no result. An a priori case counts
a zero a posteriori sum as half an error (see *Verification*, *Detection
accuracy*).

| figure | build | result | requirement | make target |
| --- | --- | --- | --- | --- |
| 16-QAM BER at 21.92 dB, where exhaustive max-log gives 9.91e-4 | 4-chain | 1.178e-3 (float K-best 1.175e-3) | at most 1.6e-3 | `accuracy` |
| 16-QAM BER at 15.35 dB, where exhaustive max-log gives 1.01e-3 | 8-chain | 1.134e-3 (float K-best 1.134e-3) | at most 1.6e-3 | `accuracy ACCURACY_BUILD=rx8` |
| 64-QAM BER at 28.96 dB against float K-best 9.96e-4 | 4-chain | 1.004e-3 | within 10 percent | `accuracy` |
| 64-QAM BER at 21.53 dB against float K-best 9.98e-4 | 8-chain | 9.896e-4 | within 10 percent | `accuracy ACCURACY_BUILD=rx8` |
| 1024-QAM BER at 42.37 dB against float K-best 9.86e-4 | 4-chain | 9.725e-4 | within 10 percent | `accuracy` |
| 1024-QAM BER at 33.25 dB against float K-best 9.88e-4 | 8-chain | 1.002e-3 | within 10 percent | `accuracy ACCURACY_BUILD=rx8` |
| 16-QAM a posteriori BER, a priori mutual information 0.5, at 20.19 dB against float K-best 9.59e-4 | 4-chain | 9.969e-4 (exhaustive max-log 8.13e-4) | within 10 percent | `accuracy` |
| 16-QAM a posteriori BER, a priori mutual information 0.5, at 14.75 dB against float K-best 9.84e-4 | 8-chain | 1.005e-3 (exhaustive max-log 9.38e-4) | within 10 percent | `accuracy ACCURACY_BUILD=rx8` |
| 64-QAM a posteriori BER, a priori mutual information 0.5, at 26.05 dB against float K-best 9.85e-4 | 4-chain | 1.006e-3 (exhaustive max-log 9.46e-4) | within 10 percent | `accuracy` |

Synthesis runs at the ASAP7 slow corner (1,876 ps), one run of the whole
design for each build (`make synth`). Slack is given by the synthesis layout
estimate, with the figure under ideal clocks in parentheses. The estimate
does not time the paths across the borders of the tree's enumerator and
merge units (see *Known issues*). The 4-chain run was made on this RTL, the
8-chain run on this RTL before the two bank copies of the channel store (two
of its registers).

| figure | build | result | requirement | make target |
| --- | --- | --- | --- | --- |
| whole design, worst setup slack | 4-chain | +52 ps (-357 ps), 9,849,007 cells, 1,904,155 flip-flops, 1.688 mm2 with 84 + 4 RAM and 24 register-file macros, 2,204 s | 533 MHz, about 1.2 million flip-flops | `synth` |
| whole design, worst setup slack | 8-chain | +22 ps (-431 ps), 11,531,676 cells, 2,216,010 flip-flops, 2.138 mm2 with 138 + 4 RAM and 24 register-file macros, 2,735 s | 533 MHz, about 8 million cells | `synth` |
| paths from an input port to an output port | 4-chain and 8-chain | APB only (PADDR to PSLVERR, PWRITE to PREADY), besides the reset gate | stream outputs from registers | `synth` |
| peak resident memory of one run | 4-chain and 8-chain | 11.2 GB and at most 13.8 GB | none, the machine has 24 GB | `synth` |

| flip-flops by unit (`synth`) | 4-chain | 8-chain |
| --- | --- | --- |
| hsd_tree (8 levels of hsd_enum and hsd_kbest, and the level delay lines) | 1,607,060 | 1,607,060 |
| hsd_sqr | 179,300 | 474,513 |
| hsd_llr | 46,950 | 46,950 |
| hsd_rotate | 25,303 | 34,403 |
| hsd_chstore | 9,148 | 15,058 |
| hsd_ingress | 5,136 | 6,768 |
| hsd_regs | 1,067 | 1,067 |
| hsd_timing, hsd_egress and the top's own registers | 30,191 | 30,191 |
| total | 1,904,155 | 2,216,010 |

`make pnr` lays out the reduced build, which holds every unit of the design
at reduced sizes, in one piece (see *Running*). It was run on this RTL with eight cores (36 minutes for the whole `make pnr`, at most 10.1 GB resident).

| figure | build | result | requirement | make target |
| --- | --- | --- | --- | --- |
| synthesis of the layout build | reduced | 932,135 cells, 234,483 flip-flops, clock missed by 76 ps by the layout estimate | 533 MHz | `pnr` |
| layout at 533 MHz, slow and fast corners | reduced | setup +15.6 and +659.7 ps, hold +21.5 and +12.9 ps | no negative slack | `pnr` |
| unconstrained endpoints, ports without a delay, unclocked register pins | reduced | 0, 0 and 0 | none | `pnr` |
| detailed routing | reduced | no router DRC violation, no unrouted net (1,016,468 nets), 959,835 cells without fill and taps, 605 x 605 um | no violation | `pnr` |
| equivalence, 22 jobs (each kept unit against the RTL, the routed netlist against the synthesized one register by register) | reduced | every job equal, 986 s | equal | `pnr` |
| synthesized netlist from X in the four-state simulator | reduced | reset (every control output known), `reduced_ppdu` and `ap_missing_tail_reduced` pass | pass | `pnr` |

## Known issues

Each line is explained in *Verification*, *Known issues*.

- The 4-chain build holds 1.90 million flip-flops against about 1.2 million planned, and the 8-chain build 11.5 million cells against about 8 million, because the a priori input nearly doubles the state of the tree's lists and delay lines.
- The synthesis of a whole shipped build builds the tree's enumerator and merge units apart, because a flat run needs more than the machine's 24 GB, so the layout estimate does not time the paths across their borders.
- Both whole builds miss the clock under ideal clocks (-357 ps from a level-7 enumerator into its merge, -431 ps on QR rotation products), which do not count the repair of a layout, so a layout of a shipped build would have to close those paths.
- The synthesis of the layout build misses the clock by 76 ps by the layout estimate on the rotate unit's Q^H y product, which the routed layout meets at both corners.
- Setup repair of the layout keeps 80 ps of margin, because the hold buffers on the APB input paths take most of their slack at the slow corner.
- The equivalence step passes every job on its exit code, and the keys that a passing verdict names as letting something off are recorded but not checked against the keys of its job's kind.
- The a priori buffer's register-file macros are placed in a fixed row by `syn/pnr_macros.tcl` to keep their M4 pins clear of router DRC violations, so a change of the ingress or the LLR unit may need a new row.
- Keeping units apart costs the layout build cells and die area (19 percent more cells for the tree's units alone), because the equivalence check proves the synthesized netlist one unit at a time and the tree gave no answer as one unit.
- The QR's `o_valid`, `o_tag` and `o_overflow` pass a few gates on the top's side before a register, because the QR already drives them from registers.
- The enumerator's interference sum adds four products in one stage, which meets the clock but reads the rule of one wide add per stage loosely.
- The pairing by tag relies on the sender keeping the rules of *Interface*, *A priori pairing*, and a sender that breaks them holds the data port for good with AP_WAIT 0, the reset value that the requirement for a late stream asks for.
- A TLAST on every a priori symbol gives outcomes that depend on when the beats arrive and raises no event, because the pairing rules take a TLAST as the end of the PPDU's stream.
- With a wait limit set, a time-out loses the a priori information of the rest of its PPDU, and which PPDU is joined first after AP_ARM depends on when its start beat is accepted.
- A tone whose wait at the data head ends in a time-out, or whose need for an a priori beat a COMMIT changes while it waits, leaves L cycles after that event rather than after an input beat, because neither is an input beat.
- `make accuracy` fails its latency check on the two a priori cases, because its testbench still times every tone from its data beat while a tone whose a priori beat arrives later leaves from that beat, so those cases' bit error rates are measured but the run does not pass.
- The 8-chain accuracy run on this RTL gave no result, so its figures come from the RTL before the data slice.
- The LLR port's symbol field counts start beats as in release 1.1, so after a data framing error it can differ from the data port's symbol field.
- Without a priori information the LLRs differ from release 1.1 only where it saturated a path distance at 2^40 - 1, because the path metric is now 50 bits wide.
- A consistent a priori gain fits the Q3.12 AP_GAIN field only for LLR gains of 1/8 and above, because the field is below 8.
- `top_rx8` and `top_reduced` run a subset of the scenarios to keep CI short, and `top_walk` and `top_ingress` run on the 4-chain build only, because framing, the RU walk and the bank logic do not depend on the chain count.
- The four-state simulator runs only some scenarios of `top` and `top_rx8`, and `make mutants` runs in it alone, so a fault that only Verilator's random initial values show is not counted.
- Nine units and the a priori slice of `hsd_ingress` have testbenches of their own, more than the hardest units that the requirements name, while `hsd_timing` is tested at the top level and by the latency proof, and the rest of `hsd_ingress` at the top level only.
- The cycle reference of the `ingress_apriori` testbench follows the slice's design, so the top-level model is the independent check of its rules.
- The vector writers of the enumerator, merge, tree and LLR testbenches run at the shipped sizes only, so faults of the reduced sizes are found by `top_reduced` alone.
- No vector exercises the flag of a saturated derotated sample, because that saturation is unreachable for 12-bit samples.
- The generated constant tables `hsd_rsqrt_table` and `hsd_sincos_table` carry no assertions.
- The gate-level run of the reduced netlist checks latency at the ports only, because the internal latency checker binds to nets that a flat netlist does not keep.
- The top-level data wait check counts cycles in which two record pairs wait to be written, because they are not visible at the ports.
- The reduced build's data wait check uses the bound of 131 cycles rather than its own 67, because the package gives its QR depth as 122, an upper bound on the actual 58.
- `ap_enable_switch` runs without output stalls, so that a COMMIT can complete in the cycle before its PPDU start.
- Arming the a priori port while the source presents beats, or while a stall holds a timed-out beat, is tested in `ingress_apriori` only, because the top-level scenarios arm with the source stopped.
- `make accuracy` and the random soak do not run in CI, because each takes 20 minutes or more.
- Exhaustive max-log in `make accuracy` is an exact search bounded by a beam candidate, because a visit of every candidate would take about 50 minutes a case at 64-QAM.
- The K-selection and enumerator proofs are bounded over narrowed value ranges, the enumerator order task runs outside CI, and on the 8-chain package only the channel-store proof was run again, to keep solver time short.
- No proof covers the a priori join, the ingress's choice of bank and tone or the data wait bound W, which are checked in simulation only.
- The two-core run time of this RTL's CI is not known, because no pinned run was made of it.
- Verilator 5.052 takes `$past` inside a generate loop from the loop's first pass, so the QR's checks keep `$past` outside generate loops.
- Verilator 5.052 never counts the taken side of an `if` whose body is a `return`, so both clamps of `usat_wide` are excluded from branch coverage.
- `--unroll-count 4` loses non-blocking writes in the QR testbench, so a new testbench that takes it must be checked against a run without it.
