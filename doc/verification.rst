Verification
============

The top-level testbench (``dv/tb/top``) drives ``hsd_top`` at its ports from
vectors written by the bit-true reference model (``dv/model``) and checks every
output beat bit for bit. It is written from this specification alone and reads
no unit's internals. It runs in Verilator and in the four-state simulator, with
assertions enabled in both, and ends with one line ``N passed, M failed``. A
run fails when any check fails or when no check ran.

Running
-------

The vector writer ``dv/tb/top/gen.py`` runs the model for each scenario and
writes the folder that the testbench reads::

   python3 dv/tb/top/gen.py --out build/top --scenario backpressure
   python3 dv/tb/top/gen.py --out build/top

Without ``--scenario`` every scenario of the test folder's group is written
(``--group``, ``top`` by default). The folders ``dv/tb/top_walk`` and
``dv/tb/top_ingress`` run the same testbench on their own groups, so that
``make test`` reports them apart. ``dv/tb/top_reduced`` compiles it on the
reduced build (``+define+HSD_REDUCED_BUILD``) with vectors that the model
writes at the reduced sizes (``HSD_REDUCED_BUILD=1`` in the environment).
``dv/tb/top_rx8`` compiles it on the 8-chain build
(``+define+HSD_RX8_BUILD``) with vectors written at eight receive chains
(``HSD_RX8_BUILD=1``). The model's self-tests run at all three sizes
(``model``, ``model_reduced`` and ``model_rx8``), and
``dv/tb/regs_reduced`` runs the register testbench on the reduced build,
where the RU table drops and saturates the fields that the build does not
hold. The 8-chain build's tests (``sqr_rx8``, ``rotate_rx8``,
``chstore_rx8``, ``top_rx8`` and ``regs_rx8``) compile the testbench of their
4-chain counterpart with ``+define+HSD_RX8_BUILD``, and ``model_rx8`` runs
the model's self-tests with ``HSD_RX8_BUILD=1``. The
testbench takes the folder as ``+vecdir=DIR`` and runs every phase listed in
its ``run.cfg``, or only those of one scenario with ``+scenario=NAME``. All
phases of one run share one latency value. A scenario that the model cannot
provide is listed in ``run.cfg`` without a folder, and the testbench counts
it as a failure. ``+stall_seed=N`` moves the random stall patterns and gaps
of every phase.

``dv/tb/top/soak.py`` runs ``random_mix`` on many seeds (group ``soak``,
which no test folder runs) against a built
testbench (``--build full``, ``reduced`` or ``rx8``, ``--first``, ``--count`` or
``--minutes``, two runs at a time). Each seed gets two phases with stall
settings drawn from the seed, in a quarter of the seeds a reset in
mid-traffic before them, and ``+stall_seed`` set to the seed. One line per
seed is appended to ``runs.tsv`` in the output folder (``build/soak`` by
default), and the vectors of every seed that fails are kept there::

   python3 dv/tb/top/soak.py --build full --minutes 30

``make test`` runs every test folder in Verilator and in the four-state
simulator. Verilator runs every phase, counts coverage and makes every
measurement (latency on every tone, the ``4096 + L`` symbol and the QR
refresh). The four-state simulator starts every variable at an unknown
value, so it finds what Verilator's random initial values cannot show: state
that reset does not set, unknown values that reach an output, a macro's
controls or an assertion, and reads out of range or of memory that was never
written. Such faults show at power-up, around a reset and at the numeric
corners. The other scenarios of ``top`` drive the same logic with other data
and stall patterns, which Verilator checks bit for bit against the model, so
the four-state simulator runs only these scenarios of ``top``
(``FOURSTATE_SCENARIOS_top`` in the Makefile, which a make command line may
override):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - test
     - Verilator
     - four-state simulator
   * - unit testbenches, ``top_walk``, ``top_ingress``, ``top_reduced``
     - every phase
     - every phase
   * - ``top``
     - every phase
     - ``qpsk_ppdu`` (the first phase, from unknown state), ``reset`` (four
       phases, a reset in traffic and accesses in the first cycle after
       it), ``registers``, ``framing``, ``idle_tables`` and
       ``commit_in_apply`` (tables and banks read before they are written),
       ``far_point``, ``identical_columns`` and ``min_noise`` (numeric
       corners)
   * - ``top_rx8``
     - every phase
     - ``qpsk_ppdu``, ``far_point``, ``full_scale_columns``, ``min_noise``,
       ``reset`` (four phases) and ``registers``

The phases keep the order of ``run.cfg``. Every phase starts from reset, but
memories and registers without reset keep what the phases before left in
them, so a shorter list can reach a state that the whole group does not.
For this reason ``commit_in_apply`` comes before ``reset`` in the group, and
its two applied commits write both RU table copies. In release 1.1, without
them, the RU walk read the table copy that no phase had written yet after
the reset in mid-traffic, and its address was unknown. The walk now stays at
entry 0 and reads nothing while the active copy is invalid, which the regs
testbench checks on copies never written since reset. In ``top_rx8`` the two
commits of ``full_scale_columns`` and of ``min_noise`` come before
``reset``. The
other scenarios of ``top`` reach no state of this kind: ``gain_change``, for
example, commits new gain and clip values over registers and banks that the
phase has written, and runs in Verilator only.

In Verilator the ``top`` and ``top_rx8`` groups each run as five parts side
by side on one build (``VERILATOR_PARTS_top`` and ``VERILATOR_PARTS_top_rx8``), so that on many
cores their longest run does not set the wall time. Every part but the last
names its scenarios and the last takes the rest, so a new scenario cannot be
left out. Each part is a run of its own from power-up, with its own stall
streams, and checks that every phase reads the same LATENCY register, equal
to the package constant.
The test passes when every part passes, and the parts' coverage is merged.

``make mutants`` compares each row of ``dv/mutants/table.tsv`` with the
four-state run of its test that ``make test`` made. Each row gets a copy of
``rtl/`` with the fault planted, and the test's four-state run is repeated
on that copy with the test's vectors, up to its first error. The
four-state simulator compiles a testbench in seconds, where a Verilator
build of the copy takes minutes.
Under ``make test mutants`` a row starts as soon as its test has passed that
run.
A row is killed only when its run fails a check or the testbench's cycle
watchdog. A run that stops while compiling is a build error, and it leaves
the row open, as do a crash and a run past the wall-clock limit (five times
the test's own run, at least ``MUTANT_TIMEOUT`` seconds).

CI run time
^^^^^^^^^^^

CI runs ``.ci/run`` on a clean clone with an empty ``HOME``. It installs the
host packages that are missing (``ccache`` among them) and NumPy, then runs
``make lint elab test coverage mutants`` with ``make formal`` beside it. One
run must finish within two hours, and the target is 75 minutes, both on two
cores. Nearly every step is a single-threaded process, so on two cores half
the CPU time bounds the wall time from below.

The CPU time is kept down in the following ways, none of which leaves out a
test, scenario, proof, threshold or mutant row:

* Each mutant row repeats its test's four-state run on the mutated copy
  (see *Running*), and the run ends at its first error. A Verilator
  rebuild of the copy had cost up to 23 CPU minutes for a row of the
  enumerator, and a faulty copy of the channel store printed 3 GB of errors
  when its run went on to the end of the testbench.
* The top-level, enumerator, tree and merge testbenches are verilated with
  ``--unroll-count 4`` (``UNROLL_TESTS`` in the Makefile), so that loops of
  more than four passes stay loops in the C++, where Verilator's default
  unrolls up to 64. The top-level testbench then compiles to 161 MB of C++
  instead of 348 MB in half the CPU time, and it runs twice as fast (16.6
  against 36.2 CPU seconds for ``qpsk_ppdu``, run one after the other). The
  tree testbench compiles to 72 MB instead of 192 MB, and the enumerator's
  verilation takes 3.1 GB instead of 4.6 GB. Every line of these tests'
  Verilator logs is the same as without the option, the counts of checks,
  tones and cover hits included. Their coverage files hold 23 more points,
  in package functions that the kept loops call. The QR tests are left out,
  because a loop kept rolled in their testbench loses the non-blocking
  writes that load each merge case, and ``sqr`` and ``sqr_rx8`` then fail.
* The testbenches' C++ is compiled without optimization, except the
  per-cycle code of the top-level tests (``-Og``) and of ``kbest`` and
  ``chstore`` (``-O1``), whose runs are long. Code that runs once is never
  optimized. With the loop option, the top-level model built at ``-O1``
  took 418 CPU seconds against 299 at ``-Og`` and ran about a sixth faster,
  which over a CI run about equals the longer build. Unoptimized it runs six
  times slower than at ``-O1``.
* Every compile goes through ``ccache``, so the Verilator runtime that every
  testbench links is compiled once.
* The unit tests of ``LINE_COVERAGE_OFF`` count their cover points only,
  since the top-level tests, ``llr`` and the other 8-chain unit tests reach
  every line and branch point that they reach.
* The four-state simulator runs the ``top`` and ``top_rx8`` scenarios of
  the table above, and Verilator runs each of the two groups in five parts
  side by side.
* The top-level scenarios hold only the symbols that their checks need, and
  write a channel set alongside a symbol where the set is not under test
  (see *Phase lengths*).
* The vector writer keeps the model's beats in memory for the stimulus
  files and writes the transmitted bits only for the phases that check
  signs.
* The enumerator proof runs on Bitwuzla, which decides it in 2 to 4 CPU
  minutes, where Yices had needed about 19.

The table gives the CPU time (user and system) of every make recipe by step,
for this version and the version before it. Both were measured on a clean
clone with an empty ``HOME``, with a make ``SHELL`` that runs bash under
``/usr/bin/time`` and so also times the C++ compiles of Verilator's own
makefiles. A recipe that calls make again is counted once. Both runs shared
the eight-core machine with other builds, which inflates CPU time as well
as wall time, and this version's run shared it with more: its unchanged
steps (four-state runs, proofs, vectors, model self-tests, lint,
elaboration and coverage) took 27 percent more CPU time than in the run
before. That run also had to be limited to ``JOBS=4`` and
``VERILATOR_JOBS=1``, because at one job per core the other builds left too
little memory for the first verilations.

.. list-table::
   :header-rows: 1
   :widths: 28 14 14 44

   * - step
     - CPU minutes, version before
     - CPU minutes, this version
     - largest items, before and now
   * - Verilator builds
     - 51.9
     - 34.3
     - ``enum`` 17.7 and 11.8, ``top_rx8`` 10.9 and 6.8, ``top`` 9.5 and
       5.6, ``tree`` 4.8 and 2.1
   * - Verilator runs
     - 58.2
     - 37.1
     - ``top`` 29.3 and 17.2, ``top_rx8`` 20.8 and 14.4, ``top_ingress``
       4.1 and 2.2
   * - mutants, 42 rows
     - 88.7
     - 6.3
     - the six ``enum`` rows 75.8 and 2.4
   * - four-state runs
     - 8.0
     - 10.0
     - ``top`` 2.0 and 2.5, ``top_rx8`` 1.9 and 2.3
   * - proofs
     - 5.2
     - 7.3
     - ``kbest`` 2.7 and 3.8, ``enum`` 2.2 and 3.1
   * - vector generation
     - 4.5
     - 5.6
     - ``top`` 1.9 and 2.5, ``top_rx8`` 1.4 and 1.8
   * - model self-tests
     - 3.4
     - 3.8
     - ``model_rx8`` 1.7 and 1.9
   * - lint, elaboration and coverage
     - 1.5
     - 2.1
     - lint 1.4 and 2.0
   * - total
     - 221.4
     - 106.7
     -

The run before took 61 minutes 16 seconds of wall time (207.3 minutes user,
14.2 system) and failed, because the copy of one enumerator mutant row lost
its build folder in mid-compile and the row stayed open. This version's run
took 27 minutes 15 seconds (103.4 minutes user, 3.3 system) at four jobs. In
it the loop option still applied to every test, so ``sqr`` and ``sqr_rx8``
failed. With the option limited to ``UNROLL_TESTS`` both were run again in
the same clone and passed, and the coverage report of ``make coverage``
then passed over every test's run (99.2 percent of lines and 98.1 percent
of branches, every cover point hit). Every other test, 41 mutant rows killed and one waived, and all
four proofs passed in that run.

Half of 106.7 CPU minutes, 53 minutes, bounds a two-core run from below.
Scaled by the unchanged steps to the load of the run before, the run takes
about 84 CPU minutes, which gives at least 42 minutes on two cores.

With the pairing by tag, the reduced build's a priori scenarios and the
widened proofs merged, a clean-clone run pinned to two cores (``taskset -c
0,1``) had passed lint, elaboration, every test in both simulators and the
four proofs 64 minutes after it started, and it had run all but the last
mutant row, when the disk filled at 66 minutes and the coverage report and
the last row could not write their files. Both then ran on that run's build
folder and passed. The mutant rows' four-state logs reach 3 GB for a row of
``chstore`` and about 17 GB for the whole build folder.

With the mutant rows ending at their first error, a clean-clone run of
this version (commit 86c5d2e) pinned to two cores on an otherwise idle
machine ran for 51 minutes 43 seconds, with 100.4 CPU-minutes user and 2.8
system and a peak of 4.5 GB resident. Lint, elaboration, every test in
both simulators, the four proofs and the 44 mutant rows (43 killed, one
waived) passed. The coverage report gave 99.3 percent of lines and 97.6
percent of branches and hit all 81 testbench cover points, but failed on
one of the 63 RTL cover points, a start beat that takes zero bytes from an
empty slice after its PPDU's TLAST, which the a priori port's readiness
without the enable had left unreached. The ``ingress_apriori`` case
``ended_stream_next_symbol`` was added for it afterwards. It hits the point
in both simulators, and the coverage report over that run's data with the
new case's coverage finds all 63 RTL cover points hit.

Phases
------

A scenario is one or more phases. Each phase starts from reset, replays one
model scenario with its own stall pattern and options, and ends in reset. The
options are columns of ``run.cfg``.

.. list-table::
   :header-rows: 1

   * - option
     - meaning
   * - ready
     - ``i_llr_tready`` pattern: ``always`` high, ``random`` (high 70 percent
       of cycles), ``single`` (one-cycle stalls 2 to 12 cycles apart),
       ``long`` (stalls of 40 to 700 cycles), ``boundary`` (stalls of 1 to
       40 cycles placed 1 cycle before to 4 cycles after every marked start
       beat) or ``stretch`` (one stall per symbol after its tone 1,000 leaves,
       of 199, 200, 201, 0, 1,000 and 50 cycles in turn)
   * - data_gap, ch_gap
     - a quarter of the beats get up to this many extra idle cycles
   * - cut
     - reset asserted 0 to 24 cycles after this many data beats were accepted
   * - overlap
     - the first channel and data beats, which must not wait for an earlier
       command, are presented in the last reset cycle and must be accepted in
       the first cycle after it, and the first APB transfer starts in that
       cycle
   * - regcheck
     - reset values, field widths and strobes of the registers are checked
       before the model's own accesses
   * - hard
     - the sign of every kept LLR of a noise-free symbol is checked against
       the transmitted bits
   * - throughput
     - at least one symbol must pass at full rate with the output never
       stalled
   * - needs
     - words, or ``-``. ``registered`` applies the rules of registered port
       readiness (see *Checks* and *Invariants*), and ``gen.py`` adds it to
       every phase of every group. The others name outcomes
       that the phase must produce: the deadline outcomes ``miss``,
       ``meet``, ``edge`` (last LLR beats 1 cycle before, at and 1 cycle
       after a deadline) and ``overflow``, the cover points
       ``claim_behind_swap``, ``slice_full``, ``held_by_channel`` and
       ``released_by_cut``, and at the a priori port ``apriori_joined``
       (every beat taken), ``apriori_early``, ``apriori_met``,
       ``held_by_apriori``, ``apriori_first_cycle`` (a beat taken in the
       first cycle after reset),
       ``apriori_repeat`` (a beat whose tag repeats or falls below the one
       taken before) and ``apriori_skip`` (a beat that skips tones of its
       symbol), and ``full_rate`` (see *Checks*)

Stalls, gaps and cut points come from fixed seeds, so a run is repeatable.

Checks
------

These checks run in every phase.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - LLR beats
     - TDATA, TKEEP and TLAST equal the model's, and TUSER equals it under the
       model's mask, beat by beat in order, with no beat missing or extra;
       no beat appears during the drain of ``2 * 400 + 64`` cycles that ends
       a phase
   * - latency
     - the testbench keeps its own model of the data slice. A tone leaves
       it in the first cycle after its input cycle and after the cycle in
       which the tone before it left that does not follow an output stall,
       and its LLR beat must be first presented ``L - 1`` cycles later plus
       the output stall cycles from that cycle on, where ``L`` is the
       LATENCY register. The input cycle is the acceptance of the data
       beat, or the acceptance of the a priori beat that the model names as
       deciding the tone (``ap_waits.txt``) when that is later. For a tone
       that the model names as timing out (``ap_timeouts.txt``) it is the
       cycle ``h + T - 1``, where ``h`` is the first cycle in which the tone
       is the head of the data slice and ``T`` the wait limit. The deciding
       beat must carry the tone's tag or a higher one, or TLAST with a lower
       tag of the tone's PPDU, as the pairing rules allow. A tone without a
       deciding beat is therefore presented ``L`` cycles plus stalls after
       its data beat was accepted. The input cycle of a PPDU-start tone
       whose need for an a priori beat a COMMIT write changes while it
       waits at the data head is not modelled, so no scenario may stall the
       output while such a tone waits
   * - LATENCY register
     - read at the start of every phase, at most 400, equal to the package
       constant ``LATENCY`` and the same in every phase
   * - throughput
     - a symbol whose 4,096 beats are accepted in consecutive cycles, with no
       output stall until its last LLR beat and no tone that leaves the data
       slice later than the cycle after its acceptance, takes ``4096 + L``
       cycles from its first acceptance to its last LLR beat
   * - full rate
     - in phases with ``full_rate``, every start beat is accepted in the
       cycle in which it is presented, ``o_data_tready`` stays high from the
       first presented data beat to the last accepted one, and ``n`` whole
       symbols sent back to back take ``n * 4096 + L`` cycles from the
       first data beat to the last LLR beat
   * - APB
     - PSLVERR and the read data under the model's mask match every access of
       the model, registers complete without a wait state, and a read of the
       RU window takes exactly one
   * - interrupt
     - ``o_irq`` equals the model's level, raised by the deadline flags where
       their enables are set, at each point the model checks it
   * - deadline
     - the testbench runs the four deadline timers of the *Flow control*
       chapter from the cycles in which start tones leave its model of the
       data slice and LLR beats are accepted, with each symbol's deadline
       from the model. It predicts the
       deadline-miss counter, its LAST_COUNT copy and the deadline-miss and
       timer-overflow flags for every read (as held in the setup phase), and
       requires ``o_irq`` high from the second cycle in which an enabled
       deadline flag is set
   * - meetings
     - items that the model asks to meet are presented in one cycle, and the
       data beat among them is accepted in that cycle. An item presented in
       the last reset cycle counts as presented in the first cycle after it.
   * - reset
     - after a cut, the LLR beats seen before the reset are the first beats
       of the expected list, and the next phase starts clean from the model's
       reset state
   * - progress
     - a phase fails when it runs past its cycle budget or when no transfer
       happens on any port for 60,000 cycles
   * - data wait
     - every data beat is accepted within ``W = D + 9`` cycles of the
       interface chapter (*Data port*) after the later of its first
       presented cycle and the acceptance of the channel beat that
       completes the pair it needs or ends that set short. The model names
       that beat for every data beat. Cycles after an output stall, and
       cycles whose data head cannot leave by the testbench's model of the
       data slice (the head term), do not count. Cycles with two or more pairs waiting
       to be written are not visible at the ports and do count, so a
       scenario must not wait behind such a backlog.
   * - a priori time-out
     - a data beat that the model names as timing out (``ap_timeouts.txt``,
       with its limit ``2^(AP_WAIT + 9)`` from the model's registers, never
       with AP_WAIT 0) times out at the end of the cycle ``h + T - 1`` of
       the latency check, and its LLR beat is timed from there. Entries
       dropped during the wait and output stalls do not change that cycle.
       The testbench's model of the a priori port flushes from reset and
       from the cycle after that time-out until the end of the first cycle
       without a presented a priori beat or a time-out, from the cycle in
       which an AP_ARM write completes on. Every time-out that the model
       names must be timed.
   * - registered readiness
     - in phases with ``registered``, the TVALID, TUSER and TLAST inputs of
       both slave ports and ``i_llr_tready`` are inverted in the middle of
       every cycle and restored before the edge, and ``o_ch_tready``,
       ``o_data_tready`` and ``o_llr_tvalid`` must not move meanwhile. This
       fails for any combinational path from those inputs to the three
       outputs, whether or not the traffic would expose it.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - scenario
     - what it checks
     - covers
   * - qpsk_ppdu
     - A QPSK PPDU with four streams, of two symbols after one channel set,
       with an RU table and a commit before the PPDU start, derotation phase
       and slope on every symbol, skipped tones and the counters after the
       drain. The output is never stalled. Register reset values are checked
       first.
     - requirement 1 (latency), throughput acceptance, requirement 3, build
       order step 1
   * - backpressure
     - The same PPDU with random stalls and data gaps, single-cycle stalls
       with data and channel gaps, long stalls, and stalls around the marked
       start beat.
     - requirement 1 (freeze keeps spacing), DR-1, DR-5, DR-13
   * - gain_change
     - A gain and clip change committed mid-PPDU with no new channel set,
       refused shadow and RU writes while the commit is pending, an ordinary
       symbol with the PPDU flag but no mark, and the first tone of the next
       PPDU using the new gain.
     - DR-3, DR-15, requirement 2, requirement 5
   * - reset
     - A reset in mid-traffic under random stalls, then a phase whose first
       channel beat, first data beat and first APB transfer meet the first
       cycle after reset. That data beat is a PPDU start with nothing to swap
       in and no RU table, so its symbol counts one missing-channel event per
       tone. A table committed at the next PPDU start, a swap, a mark with
       nothing to swap in, a reset just after the PPDU start, and the register
       reset values after it follow.
     - requirement on resets (mid-traffic and first cycle), interface section
       *Reset*
   * - registers
     - Every register, unmapped addresses, strobes, field widths, RU window
       writes with partial strobes, and refusals while a commit is pending.
     - requirement 5, DR-15
   * - framing
     - Detection before any channel set, a short channel set that is
       discarded, stray beats outside a symbol, a start inside a symbol, an
       early TLAST and a missing TLAST, with the flags and counters.
     - interface section *Symbol framing*, missing-channel path
   * - qam16, qam64
     - A noise-free and a noisy PPDU of one symbol each, at 16-QAM and
       64-QAM. The noisy channel set is written alongside the noise-free
       symbol.
     - DR-2, requirement 3 (labels, scaling)
   * - qam4096
     - A noise-free 4096-QAM PPDU with four streams and the output never
       stalled. Each receive chain carries one stream, and every stream
       reaches the same number of chains.
     - throughput acceptance at 4096-QAM, DR-2
   * - far_point
     - Received samples at full scale for every constellation, and points
       six times outside the constellation.
     - corner case far point, DR-7
   * - ru_switch
     - Adjacent tones whose RU changes between four streams and one, every
       constellation, an inactive entry and a last entry.
     - corner case RU switch, requirement 4
   * - identical_columns
     - Channels with two identical columns and zero columns.
     - corner case identical columns
   * - full_scale_columns
     - Two channel sets in which two columns are identical with every
       coefficient at -2048 - 2048j, and every other coefficient at a
       full-scale corner. The identical pair moves between the sorted
       positions from tone to tone. The first set has noise code 0 and gain
       0, the second noise code 65,535 and the reset gain, and each is
       detected on a symbol of full-scale samples and a symbol of random
       samples. IRQ_STATUS and the saturation counter are read after each
       set and must stay 0, as must every counter and flag that the model
       predicts at the end. Gain 0 is used with the smallest noise code
       because any other gain saturates the LLRs of such a channel.
     - corner case identical columns at full scale, the widened QR formats
       of the 8-chain build
   * - min_noise
     - Noise-variance codes 0, 1 and 65,535, each with its own channel set
       and marked symbol. The second and third sets are written alongside the
       symbol before them.
     - corner case minimum noise
   * - midamble_swap_frozen
     - A midamble swap to a set written during the PPDU-start symbol before
       it, with stalls landing around the marked beat and long stalls.
     - corner case midamble swap while frozen, DR-1, DR-6, DR-9
   * - commit_midamble
     - A commit made mid-PPDU before a midamble, with the table changing only
       at the next PPDU start.
     - DR-4
   * - commit_in_apply
     - A second COMMIT write meets the PPDU start that applies the first
       and gets PSLVERR. The PPDU after it runs on the committed table, and
       CTRL and STATUS read no commit pending.
     - interface sections *Shadowed registers and commits* and *Requests
       that meet*
   * - idle_tables
     - A marked symbol before any commit or channel set, whose tones are all
       inactive and without a bank, with symbol count 0 and RU index and user
       fields 0. Then a swap while the RU copy is still invalid, a commit that
       an ordinary symbol with the PPDU flag does not apply, and the PPDU
       start that does, with the counters after each drain.
     - interface sections *Reset* and *Shadowed registers and commits*
   * - noise_free_all
     - A noise-free PPDU of two symbols over scaled unitary channels, which
       mix every stream into every receive chain and keep every sample
       inside 12 bits. The RU table holds every constellation from BPSK to
       4096-QAM with four streams, BPSK with one and two streams, and RUs
       with three and four streams of mixed constellations. The sign of
       every kept LLR is checked against the transmitted bits.
     - DR-2, requirement 3 (labels)
   * - ppdu_boundary
     - Three PPDUs back to back. The first starts before any channel set,
       so its start beat and every tone miss their channel, and its tone
       4,095 has no TLAST. The second starts on the next beat and swaps in
       the set written alongside the first. The third starts inside a
       symbol cut short after tone 2,999, with a swap and a commit of new
       gain, clip and RU table, and later has a midamble mark with nothing
       to swap in. Both PPDU-start tones and the last tone before the third
       carry saturated and clipped LLRs. Every LAST_COUNT and the input-side
       COUNT registers are read after the first symbol of the second and
       third PPDU, and every counter after the drain. The phase runs with the output never stalled and with
       stalls around the marked beats.
     - DR-8, interface section *Counters*
   * - deadline
     - A PPDU of six full symbols, each stretched by one output stall so
       that its last LLR beat leaves 1 cycle before, at and 1 cycle after
       its deadline, or far from it. Then short symbols ending 1 cycle
       before, at and 1 cycle after a new deadline, and seven one-beat
       symbols cut by the next start, which overflow the timers and end two
       symbols with one beat. The flags are cleared and read back, and
       ``o_irq`` is raised by the deadline flags alone. A second phase runs
       the same traffic under long random stalls.
     - flow control section *Deadline timers*, DEADLINE register
   * - next_set_held
     - A PPDU-start symbol trails its set from the set's second beat, and
       its last two tones wait for the set's last beat. The next whole set
       follows that beat at full rate, so its first beat is held at the
       head of the channel slice behind the waiting tone, the slice fills
       and ``o_ch_tready`` is low for about ``D`` cycles under registered
       readiness. The held set then serves a marked symbol.
     - interface section *Timing at the ports*, ``a_ch_ready_slice``,
       bounded data wait
   * - framing_walk (``top_walk``)
     - Two PPDU starts two beats apart that each apply a commit, the second
       meeting the COMMIT write with the beat before it. Two PPDU starts one
       and two beats apart (two and three cycles), the first applying a
       table whose entry 1 starts at tone 0 and meeting a second COMMIT
       write, which is refused, so the second keeps that table. The same
       table with the next PPDU start 1, 2, 3 and 4 beats later, and
       ordinary and midamble starts at the same spacings. Every tone must
       carry the fields of its own RU entry. Also run with single-cycle
       stalls.
     - interface sections *RU table* and *Symbol framing*
   * - short_sets_wait (``top_ingress``)
     - A marked start waits for pair 0 of a set of 1, 5 or 59 beats, while a
       train of sets of 1, 3, 1, 7, 50 and 108 beats and a whole set arrives
       at full rate. The first of them cuts the awaited set short at the
       head of the channel slice, the mark finds nothing to swap in and
       keeps the old channel, and the held claim follows. The next mark
       swaps in the whole set.
     - interface sections *Timing at the ports* and *Requests that meet*,
       bounded data wait
   * - set_cut_running (``top_ingress``)
     - A symbol trails a set in progress, which the next first beat cuts
       short, with the next data beat in the cycle of the cut (it keeps its
       record) or two cycles later, and once with a wrong TLAST. The later
       tones have no channel. Then a tone waits for a pair whose odd beat
       never comes, until the next first beat cuts the set short, and it
       and the rest of its symbol leave without channel, each with a
       missing-channel event.
     - channel store sections *Bank states* and *Trailing reads*
   * - start_inside_fresh (``top_ingress``)
     - A marked start inside a symbol swaps to a set of 2, 20 or 59 beats
       whose pair 0 is not written. Tones 0 and 1 have no channel and count
       missing-channel events, and the later tones trail the writer. Also
       run with random stalls.
     - interface section *Channel banks*, no-channel tag
   * - claim_meets_swap (``top_ingress``)
     - A set's first beat is accepted one cycle before a marked start.
       The mark swaps in the ready set, and the new set claims
       the other bank one cycle later.
     - interface section *Requests that meet*, ``c_claim_behind_swap``
   * - framing_random (``top_walk``)
     - Eighty seeded bursts of short symbols with random start spacing (one
       beat apart included), cut by the next start or ended by TLAST, stray
       beats, skipped tones, random tables and commits, many of them meeting
       the beat before a PPDU start. Also run with random stalls and data
       gaps.
     - interface sections *RU table* and *Symbol framing*
   * - reduced_ppdu (``top_reduced``)
     - On the reduced build, a PPDU of three symbols of 256 tones after one
       channel set, over six RUs: two streams of 16-QAM, one stream of
       QPSK, an inactive RU, QPSK with 16-QAM, two streams of QPSK and
       16-QAM with QPSK. The last two entries also name fields that the
       build does not hold (four streams, 64-QAM and up, first tone bit 8),
       which are read back before the commit. Four tones are skipped, the
       second and third symbols carry a phase and a slope, and the output
       is stalled at random. The same scenario runs on the synthesized netlist of the
       reduced build (``make pnr-gates``).
     - the reduced build against the model, the two-chain QR
   * - random_mix
     - One to three PPDUs of one to three symbols, each feature below
       drawn at random from a seed (15 in this test). RU tables of 1 to 24 entries with random, tied and adjacent first
       tones, one to four streams, every constellation code and inactive
       entries. Rayleigh, single-path, unitary and rank-deficient channels
       with random noise codes, and sets cut short, ended early or without
       TLAST. Gain (zero included), clip and deadline changes committed
       before a PPDU start or mid-PPDU, a COMMIT write meeting a PPDU
       start, and writes refused while a commit is pending. Midamble and
       PPDU-start swaps to sets written alongside the symbol before, to
       sets whose first beats are written while the tones trail the
       writer (the set then completes, is followed at once by the next
       set, or is cut short while a tone waits), and marks with nothing to
       swap in. Symbols ended early by TLAST, cut by the next start or
       without TLAST, bursts of one-beat symbols, mark and PPDU bits on
       beats without start, stray beats, skipped tones, far points, and
       counters and RU entries read during traffic and after each drain.
       Run with stalls around the marked beats and with gaps.
     - combinations of the features above on one tone
   * - random_mix_rx8 (``top_rx8``)
     - ``random_mix`` on the 8-chain build from seed 15, run with
       single-cycle stalls and data and channel gaps.
     - the same at eight receive chains
   * - random_mix_reduced (``top_reduced``)
     - ``random_mix`` on the reduced build from seed 44, with up to six
       PPDUs, where the tables also name fields that the build drops or
       saturates. Run with single-cycle stalls and gaps and with long
       stalls.
     - the same at the reduced sizes
   * - ap_zero
     - The same two symbols with a priori information disabled, then
       enabled with every kept byte 0 (the bytes not kept are random) at the
       largest a priori gain. ``gen.py`` fails unless the model's two outputs
       are equal, and the testbench compares the RTL with the model.
     - zero a priori information equals none
   * - ap_random
     - Random a priori bytes (with -128 and bytes not kept) on every
       constellation and stream count from 1 to 4, two a priori gains, random
       stalls and gaps.
     - the a priori input bit for bit against the model
   * - ap_strong
     - BPSK and QPSK with every a priori byte at 127 against the sent bits,
       at a moderate and at the largest a priori gain.
     - AP-5
   * - ap_saturation
     - Every bit at 127 at noise codes 16,384 and 65,535 with the largest a
       priori gain, agreeing a priori values at a low noise code so that the
       a posteriori values saturate, and a damped a priori gain.
     - AP-1, AP-2, AP-13
   * - ap_enable_switch
     - The enable switched on and off at PPDU starts, with the a priori
       stream before, with and after its data, a refused APRIORI write, and a
       COMMIT that completes in the cycle before its PPDU start is presented.
       The port is armed before the first stream is presented.
       The stream of the first enabled PPDU is three beats longer than its
       data, and the next PPDU, with the enable off, drops them.
     - AP-3, AP-11, interface section *A priori pairing*
   * - ap_framing
     - A PPDU with misframed streams, each followed by symbols that must join
       their own a priori beats. The first symbol's stream carries a beat of
       PPDU 15 ahead, a repeated beat and a late beat of an earlier tone,
       which are dropped without an event. The a priori beats of a data
       symbol without its start bit are dropped when the next symbol is
       considered. A start bit set by mistake on tone 3,000, with the tag
       fields of the symbol it cuts, opens a cut-in symbol with zero bytes
       and one event. The last 96 a priori beats of one symbol and the first
       40 of the next are missing (one event each). The start of the next
       symbol cuts a symbol short at tone 3,500, so its tone 0 uses zero
       bytes (one event) and its later tones join. That symbol ends early by
       TLAST on tone 3,500 and is followed by 20 beats outside a symbol, and
       the PPDU's stream ends, with TLAST, in beats of a symbol whose data
       never come, which the next PPDU start drops. That PPDU joins its own
       stream. Three more PPDUs carry the same two short symbols (a missing
       beat, a repeated and a late beat, a beat past the data's TLAST, and a
       stream that ends with TLAST ten tones before its data) with the a
       priori source early, level with the data and late, and ``gen.py``
       fails unless the model's three outputs are equal. PPDU 5 has one
       symbol of 16 tones, and its stream runs two tones past the data's
       TLAST and on through a symbol 1 of 16 beats that never comes. The
       next PPDU start applies a commit that clears AP_ENABLE, and PPDUs 6
       to 14 (one symbol of 8 tones each) run with the enable clear while
       the rest of the stream is dropped. Because field 5 lies above the
       current PPDU 14, a rest still held at the port would be taken as a
       later PPDU once the enable returns, and PPDU 15, which sets it again,
       would then take zero bytes. PPDU 15 joins its own symbol 0 of 16
       tones. Its stream is presented only after the commit, because while
       the data port is at PPDUs 6 and 7 field 15 lies more than seven
       above and its beats would be dropped as earlier. Its symbol 1 is cut
       after four tones by the start of a symbol numbered 0, in that order
       on both ports, with the data port idle for 8 cycles before the
       cut-in start. The cut-in symbol of 16 tones takes zero bytes with one
       event, and symbol 2 of 16 tones joins its own stream. The model
       checks every join and event of the scenario against its own
       expectation, and counter 9 and IRQ_STATUS bit 5 with its clear are
       read back. A stream that does not wait for the data is checked by
       the model against every current PPDU that it may meet, from the one
       at which the beat two places before it left the slice. The scenario
       runs with no wait limit (AP_WAIT 0), because the start of symbol 2
       waits while it drops the 4,096 beats of symbol 1.
     - AP-4, AP-7, AP-10, AP-23, AP-27, interface section *A priori
       pairing*
   * - ap_late
     - An a priori stream 300 cycles late at tone 0 and at tone 2,000, an RU
       switch from four streams to one, a midamble swap while frozen and a
       missing channel, with a priori information enabled. The first beat of
       a channel set meets the last midamble start. Both are accepted in
       the same cycle, before the first beat reaches the channel head, so
       the mark finds nothing to swap in and the set claims the other bank
       after it. The late stream holds the data port through the head
       term, as a slow data source would.
     - AP-9, AP-12, requirement 1 with a priori, interface section *Requests
       that meet*
   * - ap_fullrate
     - Three 4096-QAM symbols of one PPDU back to back with the enable on,
       random a priori bytes, the a priori stream presented from the end of
       the channel set on and the data 154 cycles later, data TVALID and
       LLR TREADY held high. Every tone must join its own a priori beat,
       every start beat must be accepted in its first cycle and the
       symbols must take ``3 * 4096 + L`` cycles from the first data beat
       to the last LLR beat (``full_rate``). The testbench prints the
       figure, and the phase adds about 18,200 cycles to each group.
     - interface section *A priori port*, full rate with a priori
       information
   * - ap_late_reset
     - ``ap_random`` cut by a reset in mid-traffic, then a phase with a
       transfer on every port and an APB access in the first cycle after the
       reset. The a priori source presents 16 beats with the tags of PPDU 1,
       as a source that kept a stream cut by the reset would, from the first
       cycle on. The port flushes, so it takes every one of them and
       discards it. PPDU 0 runs with the enable clear, STATUS bit 11 reads
       1 until the AP_ARM write that follows the commit for PPDU 1 (after
       the 16 beats are taken), and PPDU 1 joins the stream presented after
       STATUS bit 11 reads 0, without an a priori framing event.
     - reset of the a priori port, requirement (reset in mid-traffic)
   * - ap_timeout
     - Symbols of 48 tones, each ended by an early TLAST. Beats presented
       after reset are discarded. A CTRL write of COMMIT and AP_ARM while a
       commit is pending is refused, and the AP_ARM write after the beats
       are taken ends the flush. PPDU 0's stream stops without TLAST after
       tone 19 of symbol 1, so tone 20 times out 1,024 cycles (AP_WAIT 1)
       after it became the head of the data slice, and the rest of that
       symbol and two more take zero bytes, one event each. STATUS bit 11,
       IRQ_STATUS bits 5 and 6 and counter 9 are read while the port
       flushes. The rest of the cut
       stream and 48 beats with the tags of PPDU 2 are then presented,
       taken and discarded, and PPDU 1 takes zero bytes with one event.
       AP_ARM ends the flush again, STATUS bit 11 reads 0, and PPDU 2 joins
       its own stream with no wait limit. PPDU 3 has no a priori stream,
       and a replay of PPDU 2's symbol 0 loops 32 times (1,536 beats) while
       its start beat waits at the head of the data slice and drops them.
       The start beat still times out, at the AP_WAIT of the commit it
       applies (1,024 cycles), and the rest of the replay is discarded. One
       phase runs without output stalls and one with single-cycle stalls
       and gaps. Stalls do not move a time-out, so both are timed exactly.
       A phase takes about 9,000 cycles, and the four-state run of ``top``
       leaves both phases out.
     - interface sections *Wait limit* and *Flushing and arming*, STATUS
       bit 11, APRIORI bits 11:8
   * - ap_timeout_rx8, ap_timeout_reduced (``top_rx8``, ``top_reduced``)
     - ``ap_timeout`` without output stalls on the 8-chain and the reduced
       build.
     - as ``ap_timeout``
   * - ap_zero_reduced, ap_random_reduced (``top_reduced``)
     - ``ap_zero`` and ``ap_random`` on the reduced build, two symbols of
       256 tones each over a table of 16 entries with BPSK, QPSK and 16-QAM
       on one and two streams. ``ap_random`` runs with random stalls and
       data gaps and must take every a priori beat.
     - the a priori slice, buffer, penalties and extrinsic LLRs of the
       layout build against the model
   * - ap_missing_tail_reduced (``top_reduced``)
     - Three symbols of 256 tones with the enable on, 16-QAM on two streams
       and then QPSK with 16-QAM. The a priori stream of the second symbol
       ends after tone 149, and the third symbol's stream follows at once,
       with TLAST only on the last beat of the PPDU's stream.
       Tones 150 to 255 of the second symbol must use zero bytes and raise
       one a priori framing event, and every other tone must join its own
       bytes, which the model also checks before it writes the vectors.
       Counter 9 is read after the second symbol, and IRQ_STATUS bit 5 is
       read, cleared and read again at the end. Run with single-cycle
       stalls and data gaps. The same scenario runs on the synthesized
       netlist of the reduced build (``make pnr-gates``), from unknown
       state in a run of its own.
     - *Interface*, *A priori pairing* (a priori beats missing), on the
       layout build and its netlist

The a priori scenarios run in both groups, ``top`` and ``top_rx8``, and
``top_reduced`` runs four of them at the reduced sizes. Every phase starts
from reset with the a priori port flushing, so every scenario writes AP_ARM
between two STATUS reads (bit 11 reads 1, then 0) and presents its first a
priori stream only after them (an ``apriori`` command that waits). An AP_ARM
write after beats that the port discards waits until they are taken
(``apriori_done``), so the source is stopped when it completes. The
testbench ``ingress_apriori`` drives the a priori slice and pairing of the
ingress alone against a cycle reference and an order-only reference of the
pairing rules, with every misframed case of *A priori pairing*, each run
with the a priori source early, level and late for identical outcomes,
enable switching by commits, COMMIT writes that complete while a PPDU-start
beat waits, PPDU fields past 15 and resets in traffic (see *Flow control*,
*A priori port*).

The group ``top_rx8`` runs these scenarios of ``top`` again on the 8-chain
build, with the same phases: ``qpsk_ppdu``, ``qam4096``, ``far_point``,
``ru_switch``, ``full_scale_columns``, ``min_noise``, ``reset`` and
``registers``. It also runs ``backpressure`` with random stalls and with
single-cycle stalls (``backpressure_rx8``), ``midamble_swap_frozen`` with
stalls around the marked beat (``midamble_swap_frozen_rx8``) and
``random_mix_rx8``. The phases were chosen to keep the group short while
they hold the corner cases of the requirements, the throughput acceptance,
resets and the register map. The other scenarios exercise
framing, tables and timing that do not depend on the chain count and run
on the 4-chain build only. Every scenario reads the LATENCY register,
whose CHAINS field (bits 17:16) must read 0 on the 4-chain build, 1 on the
8-chain build and 2 on the reduced build.

Phase lengths
-------------

Every cycle of a run evaluates the whole design, whatever the ports carry,
so the run time of a phase is set by its full symbols and by the channel
sets that are written while no symbol runs, 4,096 cycles each. A scenario
holds only the symbols that its checks need, and where a scenario does not
test the set on its own, the next channel set is written alongside the
symbol before the one that swaps it in. The table gives what each scenario
whose length was cut must still reach.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - scenario
     - full symbols, sets
     - what the length must reach
   * - ``qpsk_ppdu``, the ``backpressure`` phases and the first and third
       ``reset`` phases, which replay it
     - 2, 1
     - A symbol whose 4,096 beats pass at full rate for the throughput
       check, an unmarked start between two symbols, so that the symbol
       and tone counters restart under every stall pattern of
       ``backpressure``, a second symbol with nonzero derotation phase and
       slope, and more than 6,024 data beats for the reset that the first
       ``reset`` phase places 0 to 24 cycles after data beat 6,000.
   * - ``gain_change``
     - 3, 1
     - The PPDU-start symbol before the commit, so that the commit and the
       refused writes behind it fall inside a PPDU, the symbol with the
       PPDU flag and no mark, which must not apply the commit, and the PPDU
       start that does.
   * - ``reset``, second phase
     - 3, 1 alongside
     - The start beat that meets the first channel beat after reset, the
       PPDU start that applies the table and swaps, and a mark with nothing
       to swap in.
   * - ``qam16``, ``qam64``
     - 2, 2 (1 alongside)
     - One noise-free and one noisy PPDU start, each with its own set, gain
       and derotation. The tones of one symbol already take every
       constellation point through the same labels and scaling, so a
       second symbol per PPDU only repeated them with other data.
   * - ``qam4096``
     - 2, 1
     - A symbol at full rate for the throughput acceptance at 4096-QAM, and
       a derotated one, both with the sign check on every kept LLR.
   * - ``ru_switch``, ``identical_columns``
     - 1, 1
     - Every RU boundary of the table, and every kind of equal or zero
       column, lies within one symbol.
   * - ``min_noise``
     - 3, 3 (2 alongside)
     - One marked symbol for each of the noise codes 0, 1 and 65,535, each
       on its own set.
   * - ``midamble_swap_frozen``
     - 2, 2 (1 alongside)
     - One midamble swap per phase under the phase's stall pattern, to a
       set written alongside the PPDU-start symbol. The other shapes of the
       ``boundary`` pattern fall on the marked beats of the other
       ``boundary`` phases of the same run.
   * - ``commit_midamble``
     - 3, 2 (1 alongside)
     - The PPDU start on the old table, the midamble swap that must keep the
       old table while the commit is pending, and the PPDU start that
       applies the new one.
   * - ``idle_tables``
     - 4, 1
     - The marked symbol before any commit or set, the swap while the RU
       copy is invalid, the symbol with the PPDU flag that does not apply the
       commit, and the PPDU start that does.
   * - ``noise_free_all``
     - 2, 1
     - Every constellation and stream count of the table within one symbol,
       once without and once with derotation.
   * - ``claim_meets_swap``
     - none, 3
     - One claim held behind a swap. The phase runs with the output never
       stalled and without gaps, so each repetition had the same timing and
       the same bank roles with other data.
   * - ``ap_framing``
     - 9, 1
     - One symbol for each misframing case and symbols that join after
       each. The cut-in symbol fits in the length of the symbol it cuts, and
       the symbol cut short by the next start and the one ended early by
       TLAST share one symbol's length. The symbol without a start bit takes
       the time of two symbols, because its 4,096 a priori beats wait in the
       slice until the next start is the head of the data slice, and the a
       priori port takes one beat a cycle while they are dropped. The
       delivery variants use two symbols of 200 tones each, and PPDUs 5 to
       15 use symbols of 8 and 16 tones. The phase has 37,033 data beats on
       both shipped builds and 6,462 a priori beats dropped, about 10.6
       symbols of cycles in all, which the model's self-test keeps below
       12.

The other scenarios keep their length. ``deadline`` needs one full symbol
for each of the six stretch lengths, ``ppdu_boundary`` its three PPDUs and
``framing`` each of its symbols, and the model's self-tests check their
counters and deadlines symbol by symbol. ``full_scale_columns`` needs its
sets written apart, because its counters are read between them, and
``random_mix`` takes its length from its seed.

Invariants
----------

These assertions hold in every cycle of every phase. They are checked from
the first reset edge on.

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_quiet_in_reset``
     - while ``i_rst_n`` is low, ``o_ch_tready``, ``o_data_tready``,
       ``o_llr_tvalid``, ``o_pready`` and ``o_irq`` are low
   * - ``a_known_controls``
     - the control outputs are never unknown
   * - ``a_llr_known``
     - a presented LLR beat has no unknown bit
   * - ``a_llr_hold``
     - a stalled LLR beat stays presented and unchanged
   * - ``a_llr_bytes``
     - an LLR byte with TKEEP low is 0, every byte of a no-channel tone is 0,
       and a kept byte of any other tone is neither 0 nor -128
   * - ``a_llr_lanes``
     - a lane's TKEEP bits are 0 or a run of 1, 2, 4, 6, 8, 10 or 12 from bit
       0, and are nonzero exactly when the lane-valid bit is set
   * - ``a_llr_last_tone``
     - tone 4,095 leaves with TLAST
   * - ``a_llr_ppdu_tone``
     - the PPDU bit appears only on tone 0 of symbol 0
   * - ``a_data_ready_after_stall``, ``a_ap_ready_after_stall``
     - ``o_data_tready`` and ``o_ap_tready`` are low in the cycle after an
       output stall
   * - ``a_data_ready_head``
     - ``o_data_tready`` is low in a cycle whose data head cannot leave in
       it by the testbench's model of the data slice, and the scoreboard
       fails a data beat accepted in a cycle in which the data head stays
   * - ``a_ch_ready``
     - without ``registered``, ``o_ch_tready`` is low out of reset only in a
       cycle that accepts a data beat with start and mark set
   * - ``a_ch_ready_slice``
     - with ``registered``, ``o_ch_tready`` is low out of reset only if it
       was low in the cycle before, or a channel beat was accepted in the
       cycle before together with a marked start beat, or behind a data
       beat refused two cycles before, or together with a refused marked
       start (a claim held by a swap, by a beat refused for its pair or by
       a marked start that waits)
   * - ``a_ready_after_reset``
     - with ``registered``, both TREADYs are high in the first cycle after
       reset
   * - ``a_ap_ready_slice``
     - ``o_ap_tready`` agrees with a count of 0, 1 or 2 beats in the a
       priori slice, low exactly at 2. The count starts at 0 in reset, and
       every beat taken adds 1, except while the port flushes, when the
       count stays 0 and ``o_ap_tready`` must stay high. In the cycle
       after an output stall ``o_ap_tready`` is low at any count. Without
       the a priori enable term (in the cycle and the two before, and with
       no APRIORI or CTRL write completing) an entry leaves exactly when
       its PPDU field is earlier than the current PPDU, the second only
       together with the first, and otherwise any number of entries may
       leave, so the testbench follows every count that agrees with the
       port so far and fails when none is left. The current PPDU follows
       the start tones as they leave the testbench's model of the data
       slice
   * - ``a_apb_known``
     - PSLVERR, and the read data outside the RU window, are known when
       PREADY completes a transfer
   * - ``a_latency_exact``, ``a_latency_order``
     - a tone whose job reaches the ingress boundary is presented at the
       LLR port exactly while ``L`` cycles without an output stall have
       passed since the cycle before it left the data slice, and tones
       leave in the order of acceptance (checker ``hsd_latency_check``,
       bound to ``hsd_top``)

The single latency value, the order of the LLR beats and the bit-true match
with the model are checked by the scoreboard (see *Checks*).

Cover points
------------

The covergroups and cover properties of the testbench are in
``dv/tb/top/tb_cover.sv``. The RTL has cover properties of its own in the
ingress, channel-store and RU-walk modules. Both are counted in every
Verilator run of ``make test``.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins or sequence
   * - ``llr_beat_cg``
     - stream count 0 to 4, LLRs in lane 0 (0, 1, 2, 4, 6, 8, 10, 12), LLRs
       in lane 3 (0, 2, 12), PPDU tone, no-channel tone, TLAST, a kept LLR of
       magnitude 127, one of magnitude 1, a skipped or inactive tone
   * - ``stall_cg``
     - output stall runs of 1, 2 to 3, 4 to 15, 16 to 255 and 256 or more
       cycles
   * - ``data_beat_cg``
     - tone, symbol start, PPDU flag without mark, midamble mark, PPDU start,
       skip, TLAST, a presented beat held by TREADY
   * - ``apb_cg``
     - register read, write and refused write, counter read, RU window read,
       write and refused write, unmapped read and write
   * - ``c_stall_on_accept``
     - an output stall in the cycle a data beat is accepted
   * - ``c_claim_behind_swap``
     - a channel set's first beat accepted one cycle before a marked start
       beat, so that its claim waits in the channel slice behind the swap
   * - ``c_channel_slice_full``
     - ``o_ch_tready`` low out of reset
   * - ``c_wait_released_by_cut``
     - a refused data beat meeting a channel set's first beat, and accepted
       1 to 3 cycles later
   * - ``c_set_start_with_mark``
     - a channel set's first beat presented with a marked start beat
   * - ``c_stall_after_mark_1`` to ``_3``
     - an output stall 1, 2 and 3 cycles after a marked start beat
   * - ``c_single_stall``
     - a one-cycle output stall
   * - ``c_data_held_by_channel``
     - a data beat refused for a second cycle with no output stall in the
       cycle before (a wait on a channel record)
   * - ``c_midamble_while_frozen``
     - a midamble start beat presented during an output stall
   * - ``c_apb_wait_state``
     - an APB wait state
   * - ``c_irq_rise``
     - ``o_irq`` rising
   * - ``c_reset_in_traffic``
     - reset asserted while LLR and data beats are presented
   * - ``c_reset_refuses_data``, ``c_reset_refuses_channel``
     - a beat presented during reset
   * - ``c_data_first_cycle``, ``c_channel_first_cycle``, ``c_apb_first_cycle``
     - a beat accepted, or an APB transfer started, in the first cycle after
       reset
   * - ``c_ap_taken_while_frozen``
     - an a priori beat accepted during an output stall
   * - ``c_ap_with_ppdu_start``
     - an a priori beat accepted in the cycle in which a PPDU start beat is
       accepted
   * - ``c_ap_before_ppdu_start``
     - the a priori beat of symbol 0, tone 0 of a PPDU accepted while no data
       beat is presented, and the start beat of that PPDU (mark, PPDU-start
       flag and the same PPDU field) the next data beat presented, one or
       more cycles later
   * - ``c_ap_ready_rise``
     - ``o_ap_tready`` rising
   * - ``c_ap_ready_fall_after_ppdu``
     - ``o_ap_tready`` falling 1 to 3 cycles after a PPDU start beat is
       accepted
   * - ``c_ap_waits``
     - an a priori beat refused and accepted in the next cycle
   * - ``c_ap_stream_end``, ``c_ap_stream_end_early``
     - an a priori beat with TLAST accepted, on any tone and on a tone other
       than 4,095
   * - ``c_ap_tag_repeat``
     - an a priori beat accepted whose tag repeats or falls below that of the
       a priori beat accepted before it
   * - ``c_ap_tag_skip``
     - an a priori beat accepted that skips tones of its symbol
   * - ``c_ap_next_ppdu_early``
     - an a priori beat of the next PPDU accepted while a data symbol is open
   * - ``c_ap_earlier_ppdu``
     - an a priori beat of a PPDU earlier than the current one accepted
   * - ``c_data_cut_by_mistake``
     - a start beat accepted inside an open symbol with the PPDU and symbol
       fields of that symbol
   * - ``c_data_cut_by_next_symbol``
     - a start beat accepted inside an open symbol with another symbol field
   * - ``c_data_held_by_apriori``
     - a data beat refused for eight cycles in a row while no a priori beat is
       presented, with no output stall in the cycle before any of them
   * - ``c_ap_reset_refuses``
     - an a priori beat presented during reset
   * - ``c_ap_first_cycle_refused``
     - an a priori beat presented and refused in the first cycle after reset

``make coverage`` merges the coverage data of the Verilator runs of every
test in ``TESTS``, after the parts of ``top`` and ``top_rx8`` have been
merged into the data of their test, and writes its report to
``build/coverage``. A point is counted once for its source line over all
instances and runs, so it is hit when any instance hits it in any run. The
report fails when a run did not pass or left no data, when the line or
branch coverage of the RTL is below 90 percent, when an exclusion matches no
point, when no cover point of the testbench or of the RTL is found, and when
any cover point of either is not hit. Each point that is not hit is named
with its file and line. The four-state simulator counts no coverage, and
``make accuracy``, the soak runner and the reset test of the synthesized
netlist are not merged, so a cover point that only they reached would count
as not hit.

Vector files
------------

The model writes one folder per scenario (``ch_beats.hex``,
``data_beats.hex``, ``llr_expected.hex`` and its command list ``apb.txt``).
``gen.py`` turns the command list into three stimulus files, which the
testbench reads together with ``llr_expected.hex``. Every line of a stimulus
file starts with seven timing fields.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - after_ch, after_data, after_apb, after_llr
     - the item waits until this many channel beats, data beats, APB items
       and LLR beats of the phase have completed
   * - gap
     - idle cycles after those waits, before the item is presented
   * - sync
     - items of one nonzero sync id are presented in one cycle
   * - after_ap
     - the item waits until this many a priori beats of the phase have been
       taken

.. list-table::
   :header-rows: 1

   * - file
     - fields after the timing
   * - ``ch_stim.txt``
     - TUSER and TLAST (decimal), TDATA (hex)
   * - ``data_stim.txt``
     - TUSER (hex), TLAST (decimal), TDATA (hex)
   * - ``apb_stim.txt``
     - operation (``W`` write, ``R`` read, ``I`` interrupt level), address,
       write data, strobe, expected read data, read mask (all hex), expected
       PSLVERR and a flag that marks a read whose deadline bits the
       testbench supplies. An ``I`` line holds the IRQ_ENABLE value in its
       write data.
   * - ``deadlines.txt``
     - one line per symbol start, the active deadline that the symbol
       captures (decimal), no timing
   * - ``waits.txt``
     - one line per data beat, the number of the channel beat in the phase
       (from 0) that completes the pair it needs or ends that set short, or
       -1, no timing
   * - ``ap_timeouts.txt``
     - one line per data beat that times out on the a priori slice, its
       number in the phase (from 0) and its limit in cycles, no timing
   * - ``ap_waits.txt``
     - one line per data beat, the number of the a priori beat taken at the
       port in the phase (from 0, beats discarded while the port flushes
       included) that decides it, or -1 for a beat that needs none or times
       out, no timing
   * - ``llr_expected.hex``
     - TDATA, TKEEP, TUSER, TLAST and TUSER mask (hex), no timing
   * - ``sent_bits.hex``
     - one line per LLR beat, read in phases with the sign check, bit
       ``12t + j`` is the transmitted label bit of LLR ``j`` of lane ``t``,
       and a line ``-`` marks a beat that is not checked

The command list is replayed in order. A command's first item waits until
every item of the earlier commands on the other ports has completed, so the
model's order of events is kept, while the beats of one command follow each
other at full rate. An item that waits for the last beat of a channel set
starts two cycles after that beat is accepted, because the set is done only
when the beat leaves the channel register slice. ``drain`` makes later commands wait for every LLR beat
so far, ``idle N`` adds ``N`` idle cycles, and ``sync N`` lets the first
items of the next ``N`` commands meet in one cycle instead of waiting for
each other. A register access waits 16 cycles after data beats or a drain,
and 400 cycles after a channel set, so that it sees the effect of the beats
before it. ``settle N`` sets that wait to ``N`` cycles for the next access.
``apriori_done`` makes the next command of another port wait until every a
priori beat so far has been taken. ``meet N`` is ``sync N`` without requiring the data beat to be accepted in
the meeting cycle.

Detection accuracy
------------------

``make accuracy`` measures the detection accuracy of the acceptance criteria
on the RTL. The model writes one PPDU per case, of 20,000 tones over i.i.d.
Rayleigh 4x4 channels with uniform symbols and noise at the operating SNR.
The PPDU has five symbols, each with its own channel set and a marked start
beat, and the tones past 20,000 in the last symbol are skipped. The SNR is
the ratio of the received power of the four unit-energy streams to the noise
power at each receive chain. The operating SNR is the one at which the
case's reference reaches a bit error rate of 1e-3 on the same draw. It is
found by bisection over a fixed bracket, seven halvings and a final
log-linear step.

``make accuracy ACCURACY_BUILD=rx8`` makes the same run on the 8-chain
build, over 8x4 channels, in ``build/accuracy-rx8`` instead of
``build/accuracy``. The testbench is then compiled with
``+define+HSD_RX8_BUILD`` and the model runs with ``HSD_RX8_BUILD=1``.
The model names the cases of the build (``python3 -m dv.model.accuracy
--cases``).

.. list-table::
   :header-rows: 1

   * - case
     - builds
     - constellation
     - a priori LLRs
     - reference that sets the SNR
     - limit on the RTL's bit error rate
   * - ``qam16``
     - both
     - 16-QAM
     - none
     - exhaustive max-log
     - at most 1.6e-3
   * - ``qam64``, ``qam1k``
     - both
     - 64-QAM, 1024-QAM
     - none
     - floating-point K-best, K = 16, same sorted QR order
     - at most 1.1 times the reference's bit error rate
   * - ``ap_qam16``
     - both
     - 16-QAM
     - mutual information 0.5
     - floating-point K-best with the same a priori rule
     - at most 1.1 times the reference's bit error rate
   * - ``ap_qam64``
     - 4-chain
     - 64-QAM
     - mutual information 0.5
     - floating-point K-best with the same a priori rule
     - at most 1.1 times the reference's bit error rate

The bit error rate counts every used bit of the 20,000 tones (four streams,
all label bits) against the transmitted label bits. A positive value decides
0 and a negative one decides 1. In a case without a priori LLRs the value is
the LLR, and a zero LLR, which the design must never emit for a tone with a
channel, counts as an error.

A priori cases
^^^^^^^^^^^^^^

Every used bit of an a priori case carries an a priori LLR drawn from the
consistent Gaussian model ``L_A = mu * x + n``, with ``x = +1`` for bit 0
(the port's sign convention) and ``n`` Gaussian with variance ``2 mu``. The
mean ``mu = 2.0880`` (standard deviation 2.0435) gives a mutual information
of 0.5 between ``L_A`` and the bit. The model computes it by Gauss-Hermite
quadrature and bisection, and prints it beside the mutual information of
the quantized values that the detector reads.

The case sets the LLR gain to 8 (GAIN 0x0800), so that an a priori byte is
``8 L_A`` rounded and limited to 127 in magnitude, a limit 6.7 standard
deviations above the mean. APRIORI holds AP_ENABLE and a gain_A of 1/8
(AP_GAIN 0x200), the inverse of the LLR gain, as software sets it for a
consistent loop, and both are committed with the RU table before the PPDU.
TKEEP is set on the used bytes, and the beats of the skipped tones carry
zero bytes. The floating-point references take each byte times gain_A as
``L_A`` in natural units and apply the design's rule: a label bit against
the sign of its ``L_A`` adds ``|L_A|`` to the metric, and float K-best keeps
the 16 least path metrics at every level.

The figure of an a priori case is the bit error rate of the signs of the a
posteriori LLRs. For the RTL and the model these are the LLR port's
extrinsic byte plus the a priori byte, which is the a posteriori LLR at a
consistent gain_A (see *Numerics*, *LLRs*). For float K-best they are its
extrinsic LLR plus ``L_A``, and for exhaustive max-log the bits of the
candidate of least metric. A sum of 0 counts as half an error, because an
extrinsic and an a priori byte can cancel. Exhaustive max-log is reported
beside the figure and sets no limit.

Exhaustive max-log
^^^^^^^^^^^^^^^^^^

Only the signs of exhaustive max-log's a posteriori LLRs enter the figures,
and they are the label bits of the candidate with the least metric
(Euclidean distance over the noise variance plus the a priori penalty). The
model finds that candidate exactly without visiting every candidate. A beam
search of 16 candidates gives a metric that bounds the least one, and a
breadth-first search over the streams, strongest first, keeps every partial
path within that bound, so the least candidate's path is never dropped.
Every case that uses exhaustive max-log compares these bits with
brute-force max-log over every candidate at its operating SNR, on its first
500 tones at 16-QAM and 32 tones at 64-QAM, and fails on any difference. A
model self-test (``exhaustive_decisions_match_brute_force``) makes the same
comparison from BPSK to 64-QAM with and without a priori LLRs.

Testbench and checks
^^^^^^^^^^^^^^^^^^^^

The accuracy testbench (``dv/tb/accuracy``) drives ``hsd_top`` in Verilator.
It replays the model's command list strictly in order, each command
finishing before the next starts, holds ``i_llr_tready`` high and writes
every accepted LLR beat to ``llr_rtl.hex``. An ``apriori`` command queues the
symbol's a priori beats from ``ap_beats.hex`` (TUSER, TLAST, TKEEP and
TDATA in hex), and a source beside the command list presents them as the
port takes them, so the data beats that follow join them. TUSER and TLAST
are taken from the file as the model packs them, never built in the
testbench, and a value wider than ``AP_TUSER_W`` bits fails the run. The
testbench fails on a PSLVERR other than the model's, on a beat count other
than the model's, on an a priori beat left over and after 60,000 cycles
without a transfer. It also makes the latency and throughput checks of the
top-level testbench (see *Checks*) on every tone, against the model's
``L``, which the vector folder holds in ``latency.txt``. The model's command
list reads the LATENCY register before the first symbol, so the register is
compared with the same value.

``dv/model/accuracy.py`` then makes these checks per case.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - match
     - the simulation passed, and every LLR beat equals the model's in all 48
       LLR bytes, TKEEP and TLAST, and in TUSER under the model's mask, with
       no beat missing or extra
   * - figure
     - the RTL's bit error rate is within the case's limit
   * - latency
     - the simulation log reports the latency line once
   * - reference
     - where the case uses exhaustive max-log, its bits equal brute-force
       max-log on the compared tones

The figures printed are those of the RTL run, with the model's bit error
rate on the same tones beside them. The two are equal whenever the match
check passes. The run ends with a summary of every case (SNR, reference,
float K-best, exhaustive max-log where computed, model, RTL, limit and
verdict, then the beat counts, latency and run times) and with ``N passed,
M failed``. It fails when any check fails, when a file is missing or when
the testbench does not build.

Formal proofs
-------------

``make formal`` runs every proof of ``FORMAL_PROOFS`` with SymbiYosys and
prints one line per proof with its result, its depth or ``unbounded``, and
its run time, then a line ``N passed, M failed``. By default the list holds
the four proofs that CI runs, each a task of a ``.sby`` file (``kbest:bmc
enum:bmc latency:prove chstore:prove``). Anything but a pass counts as a
failure, which includes a counterexample, an undecided result, an error
and a run that exceeds ``FORMAL_TIMEOUT`` (1,200 s). ``FORMAL_JOBS`` (2) proofs run at a time,
each with one solver process. Yosys reads the sources through ``read_slang``
with ``FORMAL`` defined, so a proof checks the one-expression form of each
property. The concurrent form of the same property runs in simulation (see
*Properties in simulation*). A single proof is run with, for example,
``sby -f dv/formal/kbest.sby bmc`` in ``dv/formal``.

.. list-table::
   :header-rows: 1
   :widths: 14 40 24 22

   * - proof
     - units and configuration
     - engine
     - depth
   * - ``kbest``
     - ``hsd_kbest`` with ``K_BEST`` = 4 and ``LEVEL`` = 1, arbitrary lists
       wherever the level has a priori weight
     - smtbmc with Bitwuzla
     - bounded, 24 steps
   * - ``enum``
     - ``hsd_enum`` with ``N_STREAM`` = 2, ``LEVEL`` = 0, ``K_BEST`` = 4 and
       ``PAM_MAX`` = 4, free a priori bytes, walked by the package's
       ``ray_step``
     - smtbmc with Bitwuzla
     - bounded, 22 steps
   * - ``enum``, task ``order``
     - the ``enum`` harness with ``a_enum_children_least`` added, outside
       the default ``FORMAL_PROOFS``
     - smtbmc with Bitwuzla
     - bounded, 22 steps
   * - ``latency``
     - ``hsd_timing`` and ``hsd_egress`` with the shipped freeze delay and
       FIFO depth, segments of 2 stages (rotate, two tree levels, LLR), so
       ``L`` = 14
     - ABC PDR
     - unbounded
   * - ``chstore``
     - ``hsd_chstore`` with ``TONE_COUNT`` = 4 and ``CLAIMS_MAX`` = 2
     - ABC PDR
     - unbounded

The proofs read the 4-chain build's package, which is what CI runs. The
K-selection, enumerator, timing and egress units have the same sizes in
both shipped builds, and the channel store's record grows from 808 to 1,336
bits at eight chains. ``make formal FORMAL_DEFINES=HSD_RX8_BUILD`` runs the
same proofs with the 8-chain build's package, with results under
``build/formal-HSD_RX8_BUILD``. All four passed there in release 1.1, and
the K-selection and enumerator proofs in their present form have not been
run there.

``read_slang`` also defines ``SYNTHESIS``, so the assertions at the end of
the RTL modules, which sit under ``ifndef SYNTHESIS``, are not part of any
proof. They run in simulation only.

The harnesses are in ``dv/formal`` and drive the units at their ports only.
Each starts from reset. A bounded proof ends one step after the first
cycle in which a tone can leave the unit, because the clocked assertion is
checked one step after the cycle it samples.

K-best selection
^^^^^^^^^^^^^^^^

The checker ``hsd_kbest_check`` expands every list of a tone into its first
``K_BEST`` children in the list order of the numerics chapter: the head,
the next child, and then the least of the nearest symbol while it is
pending and the two ray fronts, ties in the order nearest, toward, away,
each ray stepped by the package's ``ray_step``. The checker makes this
choice itself rather than through the package's ``front_pick``, which the
RTL uses. A survivor names its list by its parent's path, which the
checks below need to be unique among the valid parents. The proof shows,
for every tone:

* survivor ``r`` is the head of the list it names once the survivors
  before it have taken theirs, with that child's metric and path
  (``a_kbest_list_order``). Every list therefore gives its children in
  list order, each at most once, and every advance of a list in the merge
  emits the least of its three fronts in the tie order above,
* no current head of any list sorts ahead of survivor ``r`` by validity,
  path metric and list index (``a_kbest_head_least``). Every step
  therefore emits the least current head, ties to the lower list index,
  and a survivor is invalid only when every list is exhausted, so no child
  is lost,
* the valid survivors have distinct paths whenever the children of each
  list have distinct symbols (``a_kbest_distinct``),
* with sorted lists the survivors ascend and every child left behind sorts
  after the last of them (``a_kbest_least``), so they are exactly the
  ``K_BEST`` least children in ascending metric, ties to the lower list
  index and then to the earlier position,
* the tone leaves ``KBEST_DEPTH`` cycles after it enters
  (``a_kbest_timing``).

The lists are arbitrary, except that a level without a priori weight gets
sorted lists, which the enumerator proof shows and which the merge's own
input check requires. The level has at most two bits and a priori weights
below 8, so rays carry penalty changes and lists fall as well as rise.
Metrics, increments and ``8R^2`` are below 8 or equal to the saturation
value, which keeps the solver fast while still covering ties, empty and
exhausted lists and saturation. The freeze is held low and one tone is held
at the input. The merge keeps nothing from one tone to the next, so its
output depends only on the tone that entered ``KBEST_DEPTH`` cycles
before, and the run covers that case. The unit testbench exercises the
freeze with the concurrent forms.

Planted in copies of the RTL, a list advance that takes the away ray on a
tie with the toward ray, a merge order that breaks metric ties toward the
higher list index, and a package ``front_pick`` that takes the toward ray
on a tie with the nearest symbol each give a counterexample.

Enumerator order
^^^^^^^^^^^^^^^^

The checker ``hsd_enum_check`` walks every child list of a tone from its
head and next child, with its own choice of the least front and the
package's ``ray_step``. The harness leaves the a priori bytes free and an
assertion shows that the level's weights and hard bits are those of the
numerics chapter's *A priori penalty* for the row's bytes and product. The
proof shows:

* every valid list gives each of its children exactly once: the children
  are distinct and inside the constellation, the walk ends with the list
  empty, and a valid list gives at least ``min(M, K_BEST)`` children
  (``a_enum_children_complete``), which at ``PAM_MAX`` = 4 and ``K_BEST``
  = 4 is the whole constellation. Without a priori weight it gives exactly
  ``1 + n_toward + n_away``,
* without a priori weight the children come out in non-decreasing path
  metric (``a_enum_children_ordered``).

The task ``order`` (``make formal FORMAL_PROOFS=enum:order``) also proves
``a_enum_children_least``: the head and the next child are each the least
front open at their emission, ties in the order nearest, toward, away,
each ray's children follow one another from the nearest symbol outward,
and the rays that the list holds after both emissions continue from them.
It took 524 s of that target beside other work, against 296 s for the
task ``bmc`` in a ``make formal`` run beside other work, so the default
list of ``make formal`` leaves it out, and CI checks the assertion in
simulation only. The list keeps the nearest symbol after emitting it, a
field that the numerics chapter leaves free, and the assertion reads it
to tell the nearest symbol from the ray children. The task checks the
assertion on one list chosen freely for the whole run, which covers every
choice, and a simulation checks every list.

The proof assumes that ``inv_r`` is within a relative ``2^-10`` of
``1 / r_diag`` with an exponent of 4 to 22 (the numerics chapter states
less than ``2^-11 + 2.5e-5``), or carries the no-channel code when
``r_diag`` is 0. It limits ``r_diag`` to less than 64, ``|z|`` to less
than 512 and the tone's a priori product ``P`` to less than 8, which
still reaches both constellation edges, the one-step correction, rays of
every length, weights up to ``127 * 7 * 256`` that reorder a list, and
ties. The level has no interference products. The freeze is held low and
one tone is held at the input, for the same reason as in the merge proof.
Planted in a copy of the RTL, an enumerator emission that takes the away
ray on a tie with the toward ray gives a counterexample in the task
``order``, and none in the task ``bmc``.

Latency and order
^^^^^^^^^^^^^^^^^

The harness models the ingress front as a free accept input, refused in
reset and in the cycle after a stall, followed by three stages that never
freeze and the boundary register on ``o_freeze_ingress``. The boundary
drives the tag line of ``hsd_timing``, and the tag line's valid stands for
the valid line of the datapath into ``hsd_egress``. Each tone carries a
free mark in its tag. The checker ``hsd_latency_check`` keeps the place of
every tone, the number of cycles without an output stall since its
acceptance. The proof shows, for any pattern of ``i_llr_tready``, accepts
and resets:

* ``o_llr_tvalid`` is high exactly while a tone's place is ``L``, and the
  beat carries that tone's mark, so every accepted tone leaves ``L``
  cycles plus its stall cycles after acceptance, in order, with none lost
  or repeated,
* all freeze copies are equal,
* the boundary freezes only while the slot in front of it is empty.

The proof leaves out the ingress decode, readiness and channel-store read,
the valid lines inside ``hsd_rotate``, ``hsd_tree`` and ``hsd_llr``, which
are taken to equal the tag line's, and the deadline timers. The top-level
testbench checks the valid lines against the tag line with
``a_tag_aligned`` and the latency of every tone with the checker.

Records of one set
^^^^^^^^^^^^^^^^^^

The harness drives ``hsd_chstore`` at its ports with free claims,
discards, swap requests, reads, result takes and freezes. Records arrive as
the QR returns them: the next tone of the set being written, or tone 0 of
the oldest claimed set still in the QR, which also cuts the set before it
short. Each record carries its set's claim number and its tone in two
fields at opposite ends of the word (``r_diag[0]`` and ``inv_noise``). A
read is one that the data port may make, of a live bank whose written count
exceeds the pair. The harness chooses each read a cycle ahead and registers
it, as the data front does, so the store's macro control copies see the same
read one cycle earlier than its other logic. The proof shows that the record such a read delivers, to
the even tone from the macro output and to the odd tone from the held half,
is the record of that tone written by the set that owns the bank at the
read, whole at both ends. So no tone is detected with a record of another
set or bank, or with one pieced together from two, and the records of
dropped or discarded sets never reach a live bank.

The proof assumes what the store asserts of its surroundings: no claim in
a swapping cycle, at most ``CLAIMS_MAX`` claims inside the QR, no read while
two pairs wait, and no freeze in the cycle after a read. A stand-in for the
256 x 32 macro gives a free output after every cycle without a read, as the
simulation model gives noise. The proof does not cover the ingress, which
decides when a read is made and which tone takes the result. Without the
rule that drops the records of an older set, the proof fails, which shows
that the check can fail.

Properties in simulation
^^^^^^^^^^^^^^^^^^^^^^^^

Each checker is bound to its unit by a file in ``dv/formal`` that the
testbench's file list includes. The concurrent forms run in Verilator and
in the four-state simulator.

.. list-table::
   :header-rows: 1

   * - assertion
     - where
     - test
   * - ``a_kbest_timing``, ``a_kbest_list_order``, ``a_kbest_head_least``,
       ``a_kbest_distinct``, ``a_kbest_least``
     - ``hsd_kbest_check``
     - kbest
   * - ``a_enum_children_ordered``, ``a_enum_children_complete``,
       ``a_enum_children_least``
     - ``hsd_enum_check``, every list checked
     - enum
   * - ``a_latency_exact``, ``a_latency_order``
     - ``hsd_latency_check`` on ``hsd_top``
     - top
   * - ``a_chstore_record_whole``
     - ``hsd_chstore_check``, which keeps the records of each bank's set
       by the rule of the channel store chapter
     - chstore
   * - ``a_llr_sign_best``: every kept, nonzero LLR is negative exactly
       when survivor 0's label bit is 1
     - end of ``hsd_llr``
     - llr, top
   * - ``a_sqr_diagonal_positive``: every ``r_diag`` of a record is at
       least 16
     - end of ``hsd_sqr``
     - sqr, top

Status
------

``make test`` runs the testbench in both simulators against the design and
the model, once for each of the five top-level groups: ``top``,
``top_rx8``, ``top_walk``, ``top_ingress`` and ``top_reduced``. Every phase
that each simulator runs (see *Running*) passes, and ``KNOWN_ISSUES`` is
empty. The figures below come from the clean-clone CI run of the version
that added the a priori input. The four-state simulator runs its own list
of scenarios in ``top`` and ``top_rx8``, so its counts are smaller there.

.. list-table::
   :header-rows: 1

   * - group
     - checks passed (four-state and Verilator)
     - tones measured
     - latency
     - symbols at full rate
     - longest data wait
   * - ``top``
     - 263,717 and 1,214,633
     - 86,689 and 396,498
     - 360
     - 11 and 43
     - 123
   * - ``top_rx8``
     - 211,229 and 641,553
     - 69,275 and 209,054
     - 360
     - 14 and 24
     - 1
   * - ``top_walk``
     - 12,789 and 12,789
     - 3,358
     - 360
     - 0
     - 0
   * - ``top_ingress``
     - 4,930 and 4,930
     - 1,425
     - 360
     - 0
     - 113
   * - ``top_reduced``
     - 19,114 and 19,113
     - 5,660
     - 200
     - 5
     - 12

Every LLR beat matched the model, and every measured tone gave its build's
single latency, which also equals the LATENCY register. Every symbol that
passed at full rate took ``4096 + L`` cycles. Where two figures are given,
the first is the four-state simulator's, and they differ because the random
stall patterns of the two simulators differ. No data wait exceeded the
bound of that version, 126 cycles (138 at eight chains). In the two deadline phases of ``top`` the
design's counter, flags and ``o_irq`` agreed with the testbench's timers in
both simulators, with 4 timer overflows in each phase and, in the first,
last LLR beats 1 cycle before, at and 1 cycle after a deadline.

The soak runner (``dv/tb/top/soak.py``) played ``random_mix``, on release
1.1's RTL and not since, on 261
seeds of the shipped build (about 5.3 million tones, one hour of wall time
on two runs at a time) and on 912 seeds of the reduced build in Verilator,
each seed with stall settings drawn from it and a reset in mid-traffic in
about a quarter of them, without a mismatch. It does not run in CI.

In release 1.1 the QR testbench (``sqr``) timed a full refresh of 4,096
tones in consecutive cycles at 4,214 cycles from the first beat to the last
record, both included, which was ``4096 + 118``. With the coefficient
products in two stages it times 4,218 cycles, ``4096 + 122``.

``make accuracy`` and ``make accuracy ACCURACY_BUILD=rx8`` were run on the
RTL with the a priori input, and every check of both passed (18 at four
chains, 14 at eight). In each of the nine case runs all 20,480 LLR beats
matched the model, every one of the 20,480 tones gave a latency of 360
cycles, equal to the model's ``L`` and the LATENCY register, and the five
symbols passed at full rate. The bit error rates count the first 20,000
tones (320,000, 480,000 and 800,000 bits for 16-QAM, 64-QAM and 1024-QAM).
The RTL's figure equals the model's in every run. The cases without a priori LLRs gave the
figures of release 1.1 to the last digit, at the same SNRs, and the exact
search and brute-force max-log agreed on every compared bit. For ``qam16``
the reference is exhaustive max-log, and for the other cases it is the
floating-point K-best itself. The a priori bytes had a measured mutual
information of 0.5005 and 0.5018 per bit at four chains (16-QAM and 64-QAM)
and 0.5002 at eight. Both were run again on the RTL with the QR's
coefficient products in two stages, before the a priori readiness and
cut-in changes of review rows AP-23 and AP-27, which touch the ingress
only, and gave the same figures and checks.

.. list-table::
   :header-rows: 1

   * - target
     - build
     - case
     - SNR (dB)
     - reference BER
     - float K-best BER
     - exhaustive max-log BER
     - RTL BER
     - limit
   * - ``accuracy``
     - 4-chain
     - ``qam16``
     - 21.92
     - 9.906e-4
     - 1.175e-3
     - 9.906e-4
     - 1.178e-3
     - 1.6e-3
   * - ``accuracy ACCURACY_BUILD=rx8``
     - 8-chain
     - ``qam16``
     - 15.35
     - 1.009e-3
     - 1.134e-3
     - 1.009e-3
     - 1.134e-3
     - 1.6e-3
   * - ``accuracy``
     - 4-chain
     - ``qam64``
     - 28.96
     - 9.958e-4
     - 9.958e-4
     - not computed
     - 1.004e-3
     - 1.095e-3
   * - ``accuracy ACCURACY_BUILD=rx8``
     - 8-chain
     - ``qam64``
     - 21.53
     - 9.979e-4
     - 9.979e-4
     - not computed
     - 9.896e-4
     - 1.098e-3
   * - ``accuracy``
     - 4-chain
     - ``qam1k``
     - 42.37
     - 9.862e-4
     - 9.862e-4
     - not computed
     - 9.725e-4
     - 1.085e-3
   * - ``accuracy ACCURACY_BUILD=rx8``
     - 8-chain
     - ``qam1k``
     - 33.25
     - 9.875e-4
     - 9.875e-4
     - not computed
     - 1.002e-3
     - 1.086e-3
   * - ``accuracy``
     - 4-chain
     - ``ap_qam16``
     - 20.19
     - 9.594e-4
     - 9.594e-4
     - 8.125e-4
     - 9.969e-4
     - 1.055e-3
   * - ``accuracy ACCURACY_BUILD=rx8``
     - 8-chain
     - ``ap_qam16``
     - 14.75
     - 9.844e-4
     - 9.844e-4
     - 9.375e-4
     - 1.005e-3
     - 1.083e-3
   * - ``accuracy``
     - 4-chain
     - ``ap_qam64``
     - 26.05
     - 9.854e-4
     - 9.854e-4
     - 9.458e-4
     - 1.006e-3
     - 1.084e-3

In the a priori cases 34 and 46 a posteriori sums of the RTL were 0 at four
chains (16-QAM and 64-QAM) and 23 at eight, each counted as half an error.
Counted as whole errors they would give 1.050e-3, 1.054e-3 and 1.041e-3,
still within the limits.

Each target ran on two cores of a machine shared with other runs and took
21 minutes of wall time at four chains and 19 minutes at eight. The model's
SNR search and vector writing (4.4 and 7.3 minutes) ran beside the
testbench build (10.9 and 15.4 minutes), and the simulations took 0.7 to
3.5 minutes a case.

Known issues
------------

The README lists each of these in one line. They are the limits of the
design and of its verification that are known on this version, and none of
them is a failing test.

Size and timing of the shipped builds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The a priori input makes both shipped builds larger than planned. The tree
holds 1.61 million flip-flops and 8.3 million cells, against 0.91 million
flip-flops without the a priori input (release 1.1), most of them in the
list state of the enumerators and merges and in the level delay lines. The
LLR unit grows from 19,953 to 46,950 flip-flops. The 4-chain build comes to
1.90 million flip-flops against the 1.2 million planned, and the 8-chain
build to 11.5 million cells against the 8 million planned (``make synth``).

A flat synthesis of the whole 4-chain build needs more than the machine's
24 GB. It was stopped at 24.4 GB resident after 23 minutes with two
threads, and a run with six threads ran out of memory after 17 minutes. ``make synth`` therefore
synthesizes each shipped build as one run in which the tree's enumerator and
merge units are built apart, each once, and the rest stays in the whole (see
*Tools*, *Synthesis*). The layout estimate of such a run does not time the
paths across the borders of those units. Their outputs come from registers
and each input is timed inside its unit, but no figure bounds the wires
between two of them.

Both builds meet the clock by the layout estimate. The 4-chain build met it
by 52 ps, after its first run missed by 19 ps on the channel store's bank
output to the ingress and a second, with one copy of that bank for the
ingress, missed by 6 ps on the same output. Each side of the ingress now
reads a copy of its own. The 8-chain build met it by 22 ps on the RTL before
those copies.

Under ideal clocks, which do not count the repair of a layout, both builds
miss the clock, by 357 ps on the 4-chain build and by 431 ps on the
8-chain build (on the QR's complex rotation products, and on the paths from
a level-7 enumerator into its merge). These are the paths that a layout of a
shipped build would have to close.

The split jobs (``make synth-split``, ``make synth-rx8``) time the QR and the
tree alone and the rest of the top with both as boxes whose pins are timed
as registers. They were not run on this RTL.

The QR's ``o_valid``, ``o_tag`` and ``o_overflow`` reach the write control
of the channel store and the interrupt logic of the register block through
a few gates before a register (12 cells into the write enables of the
channel store in the 4-chain build, about ten in the reduced build). They
are not registered again on the top's side. The QR drives them from
registers, so the box of the split synthesis times them as register
outputs.

The enumerator's interference sum adds four products in one stage, as one
carry chain after a carry-save reduction, before the stage that adds the two
halves. It meets the clock, but it reads the rule of one wide add per stage
loosely.

Layout build
^^^^^^^^^^^^

``make pnr`` passed on this RTL. Every one of its 22 equivalence jobs
answered equal, and the synthesized netlist passed the reset run, which
checks every control output, and both scenarios from X. With the
register-file row at 53 percent across, the layout of this netlist left 11
router DRC violations, three of them shorts to the macro's supply, at three
M4 pins of one register-file macro, so the row now sits at 52.5 percent. The enumerator's list unit and the rotate setup are proved
through a synthesis of their own with the parameters that the design gives
them, then paired register by register with their modules in the layout's
netlist (see *Tools*). The signoff report of the layout also counts the
unconstrained endpoints, the ports without an input or output delay and the
register pins without a clock, and the layout fails on any of them. The
equivalence step passes a job on its exit code alone. The keys that a
passing verdict names as letting something off are kept in its verdict line
but not compared with the keys that *Tools* lists for its kind of job.

The synthesis of the layout build misses the clock by 76 ps by the layout
estimate, on the rotate unit's product of Q^H and the derotated
sample, while the routed layout meets it at both corners.

The APB input ports reach their registers through long chains of hold
buffers. The fast corner needs them because the minimum input delay is 5
percent of the period, against the insertion delay of the clock tree, and
at the slow corner they take most of the slack of those paths. Setup repair
therefore keeps a margin of 80 ps (``SETUP_SLACK_MARGIN`` in
``syn/config.mk``), where a margin of 30 ps left -31.2 ps.

The register-file macros of the a priori buffer have their pins as 0.024 um
squares on M4 at one edge, beside the macro's own M4 supply rails. Where the
macro placer left an M5 track across a pin, the router reached the pin
through a via whose M4 enclosure broke the spacing to those rails, and every
router DRC violation of the earlier layouts (1,059 in one run and 407 in
another, all on M4) lay on such a pin column. The layout therefore places
the four macros itself (``syn/pnr_macros.tcl``) in a row 12 um apart, at a
fixed share of the core (52.5 percent across and 74 percent up), with every
pin on an M4 track and halfway between two M5 tracks, and it fails if a pin
is off that grid. The place of the row is not derived from the netlist, so
a change of the ingress or of the LLR unit may need another.

Synthesis keeps the units listed in ``syn/config.mk`` as modules, so that
the equivalence check proves the synthesized netlist against the RTL one
unit at a time and then the routed netlist against the synthesized one
register by register. Keeping them apart costs cells and die area:

.. list-table::
   :header-rows: 1

   * - units kept
     - cells in synthesis
     - die side
   * - the nine units of ``hsd_top``, ``hsd_sincos_table`` and
       ``hsd_rotate_setup``
     - about 5 percent more
     -
   * - the QR's complex and noise rotations
     - 502,940 to 531,556 (5.7 percent more)
     - 478 to 488 um
   * - the tree's ``hsd_enum``, ``hsd_enum_list`` and ``hsd_kbest``
     - 782,492 to 932,354 (19 percent more)
     - 584 to 605 um

The tree's units are kept because the tree as one unit gave no answer
within 1,500 s, also through a synthesis of its own with stage hints. The
unit jobs compare one way from two reset cycles, because registers that
synthesis removed, merged or found constant have no partner. They read the
operators of the RTL as word-level cells and compare the macros at their
pins only. The rotate unit and the QR's complex and noise rotations are
proved through a synthesis of their own, paired register by register with
their copies in the full netlist, and that synthesis must build every
operator and register as the full synthesis did, or the paired jobs fail.
*Tools*, *Layout of the reduced build* gives the settings of every job.

The gate-level run of the reduced netlist leaves out the latency checker,
which binds to nets inside ``hsd_top`` that a flat netlist does not keep.
Latency is still checked at the ports. It runs the reset testbench and the
scenarios ``reduced_ppdu`` and ``ap_missing_tail_reduced``.

A priori port
^^^^^^^^^^^^^

The pairing by tag relies on the sender, which keeps the rules of
*Interface*, *A priori pairing*:

* every PPDU start presented at the data port, a replay included, is
  numbered one above the one before, modulo 16,
* the PPDU and symbol fields are driven on every data beat,
* the a priori stream stays within seven PPDUs of the data port, also while
  AP_ENABLE is clear,
* every PPDU whose enable is set has at least one a priori beat,
* TLAST is set once in the stream of a PPDU, on its last beat, and no beat
  of that PPDU follows it.

A sender that breaks one of these rules holds the data port as a late stream
would. With AP_WAIT 0, the reset value that the requirement for a late
stream asks for, the port waits for good. Otherwise it waits for 2^(AP_WAIT
+ 9) cycles, after which the PPDU takes zero bytes and the port flushes until
software arms it (see *Interface*, *Wait limit* and *Flushing and arming*).
A TLAST on every symbol gives outcomes that depend on when the a priori
beats arrive, and it raises no event of its own.

With a wait limit set, the cycles in which a waiting beat is also held by an
output stall or by a stale stream that drains count toward the limit, and a
time-out loses the a priori information of the rest of its PPDU. Which PPDU
is the first to be joined after an AP_ARM write depends on whether its
start beat is accepted before the flush has ended.

A tone leaves exactly ``L`` cycles after its later input beat, plus the
output stalls, except in two cases that a sender can avoid: a tone whose
wait at the data head ends in a time-out counts from the time-out, and a
PPDU-start tone whose need for an a priori beat a COMMIT write changes
while it waits counts from that write (see *Interface*, *Timing at the
ports*). No top-level scenario completes a COMMIT while a PPDU-start tone
waits at the data head.

The symbol field of the LLR port counts start beats since the last PPDU
start or reset, as in release 1.1. After a data framing error it can differ
from the symbol field that the data port carried.

Without a priori information the LLRs equal those of release 1.1, except
where release 1.1 saturated a path distance at 2^40 - 1. The path metric is
now 50 bits wide, so such a tone gives the unsaturated value, and a
counter-hypothesis at the saturated metric clips where release 1.1 gave 127
with a saturation event. The scenario ``full_scale_columns`` runs its second
pass at a lower LLR gain for this reason.

AP_GAIN is an unsigned Q3.12 value below 8, so a consistent a priori gain,
the inverse of the LLR gain, fits the field only for LLR gains of 1/8 and
above.

Reach of the tests
^^^^^^^^^^^^^^^^^^

The 8-chain group ``top_rx8`` runs the subset of the 4-chain scenarios given
in *Test plan*, and every a priori scenario. The reduced build's group
``top_reduced`` runs ``ap_zero``, ``ap_random`` and ``ap_timeout`` at its
own sizes and its own ``ap_missing_tail``, but not ``ap_strong``,
``ap_saturation``, ``ap_enable_switch``, ``ap_framing``, ``ap_late`` and
``ap_late_reset``. The groups ``top_walk`` and ``top_ingress`` run on the
4-chain build only, because framing, the RU walk and the bank logic do not
depend on the chain count.

The four-state simulator runs only the scenarios of ``top`` and ``top_rx8``
that ``FOURSTATE_SCENARIOS_top`` and ``FOURSTATE_SCENARIOS_top_rx8`` in the
Makefile name (see *Running*), and Verilator runs every phase. ``make
mutants`` runs each row's test in the four-state simulator only, so a fault
that only the random initial values of Verilator would expose is not
counted.

Nine units (``hsd_sqr``, ``hsd_chstore``, ``hsd_rotate``, ``hsd_enum``,
``hsd_kbest``, ``hsd_tree``, ``hsd_llr``, ``hsd_egress`` and ``hsd_regs``)
and the a priori slice of ``hsd_ingress`` have testbenches of their own,
more than the hardest units to which the requirements limit unit
testbenches. ``hsd_timing`` is tested at the top level and by the latency
proof, and the rest of ``hsd_ingress`` at the top level only. The cycle reference of ``ingress_apriori`` follows the design of
the slice rather than the specification alone, so the top-level model,
written from the specification, is the independent check of the same rules.
The vector writers of the ``enum``, ``kbest``, ``tree`` and ``llr``
testbenches run at the shipped sizes only, so a fault that only the reduced
sizes show is found by ``top_reduced`` alone, as a read of the enumerator's
penalty sums past its two label bits was.

The delay of the flag of a saturated derotated sample was lengthened with
the rotate stage of the 8-chain build, but no vector exercises it, because
that saturation is unreachable for 12-bit samples. Its branch is excluded
from coverage with that bound. The generated constant tables
(``hsd_rsqrt_table`` and ``hsd_sincos_table``) carry no assertions.

The data wait check of the top-level testbench cannot leave out cycles in
which two record pairs wait to be written, because they are not visible at
the ports (see *Checks*). A channel source that pauses inside a set delays
the data beats that need that set, so the bound ``W`` is checked while the
set arrives at one beat per cycle. ``W`` is measured, not proved. On the
reduced build the check takes ``D`` from the package constant
``SQR_DEPTH`` (see *QR arithmetic*, *Ports and timing*), so its waits are
checked against 131 cycles rather than its own ``W`` of 67.

The scenario ``ap_enable_switch`` runs without output stalls so that a
COMMIT can complete in the cycle before its PPDU start. The a priori joins
under stalls around the marked beats come from ``ap_late``. The top-level
scenarios arm the a priori port only while the source is stopped, so a
source that still presents beats at the arming, and a timed-out beat still
held by a stall at the arming, are tested in ``ingress_apriori`` only. The
model cannot see cycles, so a scenario names each time-out that it expects
(``ap_timeouts.txt``), and a time-out that no scenario names is found in
simulation only.

The accuracy testbench times every tone from its data beat. Since the data
slice, a tone whose a priori beat is accepted after its data beat leaves
from that a priori beat, so the two a priori cases of ``make accuracy``
measure 361 to 362 cycles from the data beat and fail the run, although
every LLR beat equals the model and both meet their bit error targets. The
top-level testbench times the same tones from the later input beat. The
8-chain run of ``make accuracy`` on this RTL gave no result, and its
figures in the README come from the RTL before the data slice.

``make accuracy`` takes about 20 minutes a build and does not run in CI,
nor does the random soak of ``dv/tb/top/soak.py``. The soak never places the
first beat of a set one cycle before a marked start, nor a start inside a
symbol on a set whose first pair may not be written yet, because their
outcome depends on the length of a gap. The directed scenarios
``claim_meets_swap`` and ``start_inside_fresh`` cover those two cases.
Exhaustive max-log is an exact search bounded by a beam
candidate (see *Exhaustive max-log*), because a visit of every candidate
would take about 50 minutes a case at 64-QAM, extrapolated from 32 tones.
Each run therefore compares it with brute-force max-log on the first 500
tones at 16-QAM and 32 tones at 64-QAM only.

Proofs
^^^^^^

The proofs are those of *Formal proofs*, and they leave these parts to
simulation:

.. list-table::
   :header-rows: 1

   * - limit
     - reason or effect
   * - K-selection and enumerator proofs bounded at 24 and 22 cycles, over
       metrics, increments and weights below 8 in the merge, and
       ``r_diag`` below 64, ``|z|`` below 512 and an a priori product
       below 8 in the enumerator
     - solver time, 299 and 296 s in a ``make formal`` run beside other
       work, 456 CPU seconds for the whole target
   * - enumerator order (``a_enum_children_least``) proved only by the task
       ``order``, which CI leaves out
     - 524 s, so CI checks the assertion in simulation only
   * - assertions at the end of the RTL modules
     - they sit under ``ifndef SYNTHESIS``, which ``read_slang`` defines,
       so they run in simulation only
   * - latency proof on segments of two stages (``L`` = 14), with the valid
       lines inside the rotate, tree and LLR units taken equal to the tag
       line
     - ``a_tag_aligned`` and the latency checker cover them on the whole
       design in simulation
   * - channel-store proof at the store's ports, at 4 tones
     - the choice of bank and tone in the ingress is checked in simulation
       only
   * - a priori join
     - no proof covers it
   * - proofs on the 8-chain package
     - the channel-store proof passed on this version (35 s), and the other
       three were not run again there

Simulators and tools
^^^^^^^^^^^^^^^^^^^^

No clean-clone ``.ci/run`` of this RTL was pinned to two cores, so its
two-core run time is not known. The last pinned run, on the RTL before the
wait limit, is described in *CI run time*.

The top-level, enumerator, tree and merge testbenches are verilated with
``--unroll-count 4`` (see *CI run time*). A loop kept rolled loses
non-blocking writes in the QR testbench, so a new testbench that takes the
option must be checked against a run without it.

Verilator 5.052 takes ``$past`` of a signal inside a generate loop from the
loop's first pass, so the checks of the QR keep ``$past`` outside generate
loops. It also never counts the taken side of an ``if`` whose body is a
``return``, so both clamps of the enumerator's distance saturation
(``usat_wide`` in ``rtl/hsd_enum_list.sv``), which the ``enum`` testbench
reaches, are excluded from branch coverage with that reason.
