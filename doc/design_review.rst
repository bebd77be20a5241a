Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each finding below was
fixed in the plan. A row names its covering test once that test exists and
passes, and says "not yet covered" until then.

Rows DR-12 onward are faults found in the landed design. The change that
registers both TREADY outputs and bounds the data wait (DR-16 and DR-17) was
given, with the requirements and the specification, to a reviewer who had no
part in it before its RTL was written. Its findings are DR-18 to DR-24, and
each was fixed in the change before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-1
     - Back-to-back channel-store reads followed by a freeze one or two
       cycles later overwrite or lose a captured record, so a tone is
       detected with its neighbour's channel.
     - high
     - The read is issued in the never-frozen front, and its result register
       is the first frozen stage. The macro model does not hold its output.
     - chstore testbench (freeze 1, 2 and 3 cycles after back-to-back reads at a bank boundary), top testbench scenarios backpressure and midamble_swap_frozen
   * - DR-2
     - 64-QAM with R scaled by the constellation factor but 1/R_ii not
       scaled gives a center 6.5 times too small and wrong hard decisions
       without noise.
     - high
     - The rotate unit takes the reciprocal of the scaled diagonal itself,
       so the center estimate and the distances use the same R.
     - top testbench scenarios qam16, qam64 and qam4096 (noise-free, every kept LLR sign checked at 4096-QAM), enum testbench
   * - DR-3
     - A gain committed at a PPDU start without a new channel set is not
       applied, because the gain was folded into the record.
     - medium
     - The record holds 1/sigma^2 only, and the gain is captured with each
       tone.
     - top testbench scenario gain_change
   * - DR-4
     - A commit made mid-PPDU is applied by a midamble mark, and the rest of
       the PPDU uses the wrong RU table.
     - high
     - Commits apply only at a marked beat that also carries the PPDU-start
       flag.
     - top testbench scenario commit_midamble, regs testbench
   * - DR-5
     - A one-cycle output stall delays tones accepted after it and gives
       waiting beats L+1, so no single latency exists.
     - high
     - Registered TREADY drop, a never-frozen front, and the refused slot
       meeting the freeze at the boundary.
     - egress testbench (latency of every tone under random and single-cycle stalls), top testbench scenario backpressure
   * - DR-6
     - A set that starts just before a mark writes the bank being read, and
       a same-cycle mark and set start have two writers of the bank state.
     - high
     - The target bank is chosen when the set's first beat is accepted, and
       a same-cycle swap happens first while the set's claim waits a cycle.
       The channel TREADY falls only if the slice fills.
     - chstore testbench (claim and mark in one cycle, claims just before and after a mark)
   * - DR-7
     - A PAM-64 center beyond 66 is clamped to 63 and then corrected to 65,
       which is not a symbol.
     - high
     - The correction applies only when the corrected symbol lies inside the
       constellation.
     - enum testbench (centers far outside every constellation), top testbench scenario far_point
   * - DR-8
     - A PPDU-start beat that is also a swap has no defined winner between
       the counter snapshot, clear and increment.
     - medium
     - The PPDU-start flag travels with the tone, each counter restarts at
       its own event point, and a same-cycle event counts toward the new
       PPDU.
     - regs testbench (restarts with same-cycle events)
   * - DR-9
     - A channel set that starts with its marked symbol stalls the data port
       for 4,096 + 300 cycles.
     - high
     - Detection reads a bank still being written, behind the write
       pointer, with two records per word.
     - chstore testbench (set starting with its marked symbol, the stall after a swap at most the QR depth plus 11 cycles and every data wait at most the bound W = D + 9 of *Interface*)
   * - DR-10
     - Explicit child lists and an unscalable QR give about 1.8 million
       flip-flops and no layout size.
     - high
     - Compact child lists, unit parameters for chains and streams, and a
       reduced layout build selected by the package.
     - ``make synth`` on the full build (flip-flops and cells by unit in the README), ``make pnr`` on the reduced build
   * - DR-11
     - A record of 53 values at 16 bits does not fit 21 macros of 39 bits.
     - low
     - The record is 792 bits, and two records per word fit 41 macros per
       bank against a budget of 41 fixed in the package.
     - elaboration check in hsd_chstore against the package budget, run by make lint and make elab
   * - DR-12
     - Two sets written back to back into one bank, with a mark between
       them, let a symbol use set 1 for its first tones and set 2 for the
       rest.
     - high
     - Records carry their bank through the QR, a claim clears the bank's
       written count, and records of sets claimed earlier are dropped.
     - chstore testbench (two sets into one bank with a mark between them)
   * - DR-13
     - A one-cycle stall on tone A closes a two-cycle gap to tone B inside a
       fall-through egress FIFO, so B leaves one cycle early.
     - high
     - The egress FIFO stores empty slots too.
     - egress testbench (directed two-tone case and random gaps)
   * - DR-14
     - An RU table with fewer entries than the previous one lets the walk
       continue into stale entries.
     - high
     - Each entry has a last bit that stops the walk.
     - chstore testbench (random last bits), top testbench scenario ru_switch
   * - DR-15
     - A gain written after a commit but before the PPDU start is applied
       together with the committed table.
     - medium
     - Writes to the shadowed registers are refused with PSLVERR while a
       commit is pending.
     - regs testbench, top testbench scenario gain_change
   * - DR-16
     - The data TREADY depends in the same cycle on the data TUSER, and the
       channel TREADY on the data TVALID and TUSER through a swap, so an
       upstream whose TVALID follows its TREADY closes a combinational loop
       through the block.
     - high
     - A two-entry register slice sits behind the channel port and every
       channel event is decoded at its head. The data port decides its TREADY
       one cycle ahead from the state after the current cycle's events. Both
       TREADYs are flops ANDed with the reset.
     - top_ingress testbench (inputs changed within a cycle must not move
       either TREADY or the LLR TVALID), chstore testbench assertions, port-to-
       port section of ``make synth``
   * - DR-17
     - A marked start waits for the set in the other bank while short channel
       sets arrive back to back, and each new first beat claims that bank
       again, so the data port waits as long as the sets keep coming.
     - high
     - A data beat refused for its record pair holds every channel claim, a set
       cut short is discarded when the cutting first beat reaches the slice
       head, and the wait is bounded by W = D + 9 cycles (Interface, Timing at
       the ports).
     - chstore testbench (short sets at full rate, every wait measured against
       W), top_ingress scenario short_sets_wait
   * - DR-18
     - With readiness registered from the written count before a claim, a
       marked start accepted in the cycle after a claim of the ready bank reads
       pair 0 of the dropped set.
     - high
     - Readiness is computed from the state after the cycle's events, where a
       claim leaves no pair written. An assertion checks that no tone is
       accepted before its pair is written.
     - chstore testbench (claims next to marks)
   * - DR-19
     - A set cut short by a first beat that claims the same bank in the same
       cycle is discarded after the claim, which kills the new set.
     - medium
     - The claim wins and the new set keeps the bank, and the framing error is
       still raised.
     - chstore testbench (short sets cut by first beats), top_ingress scenario
       short_sets_wait
   * - DR-20
     - Between symbols an unmarked start waits for pair 0 of the other bank,
       which it never reads, so a channel source pausing after a first beat
       holds it without bound.
     - high
     - From the second cycle of a wait the readiness is exact for the refused
       beat, whose TUSER cannot change.
     - chstore testbench (waits of every start kind), top_ingress wait check
   * - DR-21
     - One stall or backlog cycle during a wait clears the claim hold, so a new
       set can claim the bank and the wait starts over.
     - low
     - The hold follows only from the refused beat and its pair readiness.
     - chstore testbench
   * - DR-22
     - The reset gate on both TREADYs and the LLR TVALID is a path from an
       input port to an output port.
     - medium
     - Kept, because no port may accept a transfer while its logic is in reset.
       It is the only such path outside the APB interface, and the reset port
       is not timed before placement.
     - port-to-port section of ``make synth``
   * - DR-23
     - The register slice moves the channel events after the port's accepting
       cycle, so a first beat accepted one cycle before a marked start no
       longer claims in time, and a held one-beat set could raise two framing
       errors.
     - medium
     - The specification gives every channel event in port terms, and each beat
       raises its framing errors once.
     - top_ingress scenario claim_meets_swap, chstore testbench
   * - DR-24
     - A wait bound of the QR depth plus a guessed margin can be exceeded.
     - low
     - W is the named sum of the stages, D + 9, and the worst wait measured is
       D + 4 at QR depths of 41 and 301.
     - chstore testbench
   * - DR-25
     - A marked start inside a symbol (a framing error) meets pair 0 of its new
       set not yet written, and tones 0 and 1 would be detected with stale
       records.
     - medium
     - Tones 0 and 1 of such a symbol are detected without channel and raise
       the missing-channel event.
     - top_ingress scenario start_inside_fresh, chstore testbench
   * - DR-26
     - Tones of a symbol cut short by a PPDU start one to three beats later,
       with or without a commit, get another entry's user, stream and
       constellation fields, and an assertion in the walk fires.
     - high
     - Entries 0 and 1 of each RU copy are kept in flip-flops beside the macro,
       and the walk runs in the cycle after acceptance, so it finishes with a
       table before the next commit switches it.
     - top_walk scenarios framing_walk and framing_random, chstore testbench
       (start spacings of 1 to 4 beats), regs testbench (head entries)
   * - DR-27
     - Once a deadline is set the model stops predicting the deadline counter
       and flags, so no top-level test can fail on them.
     - medium
     - The testbench runs the deadline timers from the port timing and checks
       the counter, the status and interrupt bits and ``o_irq``.
     - top scenario deadline (misses one cycle either side of the deadline,
       timer overflows)
   * - DR-28
     - The record carries 64 bits of diagonal reciprocals that nothing reads,
       about three macros per bank.
     - low
     - The field is removed, and the QR and rotate units share one Newton step
       module.
     - sqr testbench (every record bit against the model), rotate testbench
   * - DR-29
     - The QR's saturating rounding wraps for sums within 2^15 of the top of
       its input.
     - low
     - The sum and result are one bit wider. No tone reaches that range.
     - sqr testbench (directed rounding cases)
   * - DR-30
     - Synthesis merges the equal freeze copies into one register that drives
       about a million enables.
     - high
     - The copies are kept apart in synthesis.
     - freeze section of ``make synth``
   * - DR-31
     - The enumerator's square of the error and its product of R and the error
       miss the clock by 49 ps in one stage.
     - high
     - Partial products in one stage, summed in the next, with the enumerator
       depth kept at 16.
     - ``make synth SYNTH_TOP=hsd_enum SYNTH_PARAMS=LEVEL=7``, enum, tree and
       top testbenches
   * - DR-32
     - One register of the LLR scale drives 144 multipliers.
     - medium
     - Each level has its own copy.
     - ``make synth SYNTH_TOP=hsd_llr``, llr testbench
   * - DR-33
     - One merge step's placement of the moved list misses the clock by 154 ps
       in the flat synthesis.
     - high
     - The comparisons of the moved list's next child are made one step early,
       so the placement select leaves a register.
     - ``make synth SYNTH_TOP=hsd_kbest``, kbest, tree and top testbenches
   * - DR-34
     - At the reduced build an RU entry written as 0x02015000 / 0x00120000
       (first tone 0, active, 2 streams, users 1 and 2, 16-QAM) is read at
       the positions of the reduced packed entry, so every beat carries
       users 0x2015, no valid lane and TKEEP 00.
     - high
     - The package names the register position of every field and maps an
       entry to and from its stored form. Fields a build does not hold are
       dropped on write and read as zero, and the stream count and
       constellation code saturate at the build's largest.
     - top_reduced (``reduced_ppdu``), regs_reduced, regs, top, top_walk
   * - DR-35
     - At the reduced build a 2-bit permutation entry of 2 or 3 reads the
       modulation of a stream that does not exist, and the LLR sign checker
       writes past its lane array in the same case.
     - medium
     - Stream indices are ``$clog2(N_STREAM)`` bits wide, and assertions
       check every permutation entry and level stream against the stream
       count.
     - ``make lint`` on the reduced build, rotate and llr testbenches
   * - DR-36
     - The enable, write flag and address of the 41 macros of a bank each
       come from one register. With ideal wires the store alone misses the
       clock by 2,041 ps, and only the layout estimate's buffering hides it.
     - high
     - Each group of seven adjacent macros has its own copies, kept apart in
       synthesis and loaded a cycle ahead from the ingress's next read and
       the pair buffer's next head. Assertions check each copy against the
       cycle's access.
     - ``make synth SYNTH_TOP=hsd_chstore`` (+175 ps with ideal wires),
       chstore, top and top_ingress testbenches, chstore proof
   * - DR-37
     - The specification gave the derotation centre as 2048 and said nothing
       of the RU entry, the stream count or the constellation codes at a
       build with fewer streams, tones or levels, so the model could not
       give vectors for the reduced build.
     - medium
     - The centre is ``N_TONE / 2``, and *Interface*, *RU table* gives the
       entry rules for every build. The model takes every size from the
       package.
     - model_reduced, top_reduced
   * - DR-38
     - The equivalence check of the flat routed netlist of the reduced build
       ends without an answer after 30 minutes, and so does a job of the
       rotate unit alone, on its multipliers.
     - high
     - Synthesis keeps the units as modules. Each unit is proved against the
       RTL with the other units boxed, and the routed netlist is paired with
       the synthesized one register by register. The rotate unit is proved
       through a synthesis of the unit alone, paired with its copy in the
       full netlist.
     - equivalence step of ``make pnr``
   * - DR-39
     - The synthesized netlist of the reduced build ran only a register
       scenario, with no detection checked against the model.
     - medium
     - The gate-level run takes the ``reduced_ppdu`` scenario from the model
       at the reduced sizes.
     - gate-level step of ``make pnr``
   * - DR-40
     - Hold buffers that the fast corner needs on an APB input path take the
       slow corner's setup slack to -8.6 ps after routing.
     - medium
     - Setup repair in the layout keeps 80 ps of margin. A margin of 30 ps
       held on one netlist and left -31.2 ps on the next, whose die is 10 um
       wider.
     - layout step of ``make pnr``
   * - DR-41
     - The equivalence job of the QR unit gives no answer within 1,500 s on
       the products of its complex rotations, in two runs of one version,
       after it had answered on the version before.
     - high
     - The complex and noise rotations of the QR, which have no parameters,
       are kept as units of their own in the layout build and proved like
       the rotate unit through a synthesis of their own. The QR's job boxes
       them.
     - equivalence step of ``make pnr``
   * - DR-42
     - A second COMMIT written in the cycle in which a PPDU start applies the
       first stays pending, so the next PPDU start exchanges the RU copies
       back and the PPDU after that runs on the old table, while a COMMIT
       one cycle earlier is absorbed.
     - medium
     - A COMMIT write while a commit is pending, the applying cycle
       included, is refused with PSLVERR and has no effect.
     - regs testbench (COMMIT while pending, in the applying cycle and in the cycle after), top testbench scenario commit_in_apply, top_walk scenario framing_walk
   * - DR-43
     - A channel TREADY that follows the same cycle's channel TVALID (ORed
       into the register) passes the top test, whose phases with the
       registered-readiness check never see channel TREADY low.
     - medium
     - A phase in which the next set is held behind a waiting tone, so the
       slice fills and channel TREADY stays low for about the QR depth.
     - top testbench scenario next_set_held
   * - DR-44
     - The full QR refresh time and the latency of the accuracy runs are
       not measured.
     - low
     - The QR testbench times 4,096 tones in consecutive cycles against the
       QR depth of *QR arithmetic*, and the accuracy testbench checks the latency of
       every tone.
     - sqr testbench, ``make accuracy``
   * - DR-45
     - The survivor path checks of the enumerator, K-best and tree
       testbenches pass an unknown symbol in the four-state runs.
     - low
     - The paths are compared with the case inequality.
     - enum, kbest and tree testbenches
   * - DR-46
     - A flat synthesis of the whole 4-chain build needs more than the
       machine's 24 GB (stopped at 24.4 GB resident after 23 minutes, with
       two threads), so ``make synth`` could not time the full-size design.
     - high
     - Each shipped build is synthesized as a whole, with the tree's
       enumerator and merge units built apart, each once (13.8 GB at most).
       ``hsd_timing`` and ``hsd_egress`` stay in the top's own logic, because
       a run of that size keeps every port of a kept unit, and the tag line's
       valid bits, read only by assertions, would keep 354 flip-flops.
     - ``make synth``
   * - DR-47
     - In the whole-design synthesis the channel store's bank register drives
       the bank bookkeeping, the macro selects of both banks and the
       ingress's bank choice, and its output to the ingress is the latest
       path, missing the clock by 19 ps by the layout estimate.
     - medium
     - The ingress reads copies of its own, the active bank on its data
       side and the claimed bank on its channel side, kept apart in
       synthesis and checked against the bank register by an assertion.
     - ``make synth``, chstore testbench and proof, top testbench
   * - DR-48
     - From unknown values, ``o_llr_tlast`` stays unknown after reset while
       ``o_llr_tvalid`` is low, because the LLR payload register has no
       reset. The gate-level reset run did not check it, nor ``o_ap_tready``.
     - medium
     - TLAST is low while TVALID is low, and the reset run checks every
       control output of the top.
     - gate-level reset run of ``make pnr``
   * - DR-49
     - With the register-file row at 53 percent across the core, the layout
       of this netlist leaves 11 router DRC violations, three of them shorts
       to the supply, at three M4 pins of one register-file macro.
     - high
     - The row sits at 52.5 percent across.
     - layout step of ``make pnr``

Eight receive chains
--------------------

The 8-chain build was reviewed in the same way before its RTL: the plan's
section on eight chains, with the requirements and the specification of the
4-chain build, went to a reviewer who had no part in it. The reviewer
recomputed the record (1,304 bits before the wider R fields), the QR depth,
the rotate depth and the sum widths, and found the three faults RX8-1 to
RX8-3. RX8-4 was found while the change was built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - RX8-1
     - The 8-chain build is about 8 million cells. A flat synthesis needs
       about 22 of the machine's 23 GB, and synthesizing unit by unit loses
       the port-to-port check and the paths between units (the ingress read
       request to the store's macro controls, the freeze fan-out).
     - medium
     - The 8-chain build is synthesized as two jobs: the QR alone, and the
       rest of the top flat with the QR as a box whose pins are timed as one
       register stage, which keeps the port-to-port and cross-unit paths.
     - ``make synth-rx8``: the QR job (2.32 million cells, +129 ps by the
       layout estimate) and the job for the rest of the top (4.82 million
       cells, +147 ps, 12.2 GB at its peak) pass the joint report, with
       port-to-port paths on APB only and every QR pin at least +636 ps on
       the top's side
   * - RX8-2
     - Eight chains with every coefficient at -2048 - 2048j and two
       identical columns: the QR element reaches 131,072 LSB/16 against an
       18-bit limit of 131,071, and the rounded R off-diagonal reaches
       32,768 against a 16-bit limit, so the overflow flag and counter fire
       on legal input.
     - low
     - The 8-chain build widens the element (19 bits), the column norm
       (35 bits) and R (17 bits) by one bit. No legal input raises the
       overflow flag at either chain count.
     - sqr and sqr_rx8 testbenches (full-scale identical columns, overflow
       low), top and top_rx8 scenario full_scale_columns
   * - RX8-3
     - A driver that reads a new chain-count field on a release 1.0 part
       gets 0 in every unlisted bit, so a field that counts chains reads 0
       chains there.
     - low
     - The field CHAINS (LATENCY bits 17:16) is a code that reads 0 on the
       4-chain build, so 0 means four chains on every part.
     - regs, regs_rx8 and regs_reduced testbenches, top and top_rx8
       scenario registers
   * - RX8-4
     - At eight chains the QR's record rounding kept a 16-bit output with
       the saturation flag above it, so the flag landed in the sign bit of
       the 17-bit R off-diagonal and every negative off-diagonal came out
       wrong (wrong LLR signs on dense channels).
     - high
     - The record rounding saturates each field at its own width (R_W for
       R, 16 bits for Q^H) at both ends.
     - sqr_rx8 testbench (every record bit against the model), top_rx8

A priori LLR input
------------------

The plan's section on the a priori input was reviewed in the same way before
its RTL, with the requirements, the whole plan and the specification of
release 1.1, by a reviewer who had no part in it. The reviewer recomputed
the latency (about 345 cycles), the record (one more macro a bank for a
noise-variance field) and the path metric (about 50 bits), and found the
five faults AP-1 to AP-5.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AP-1
     - Noise code 16,384, LLR gain 1, gain_A 1 and L_A = +127 on a bit with
       channel evidence +3: the penalty alone is about 2^41, above the
       40-bit metric, so every counter-hypothesis saturates and the output
       is 60 - 127 = -67 where +3 is right.
     - high
     - The path metric is 50 bits wide, and every penalty sum fits
       unsaturated up to the noise code 16,384 at any gain_A code (Q3.12,
       below 8). A counter-hypothesis at the saturated metric counts as
       absent.
     - top and top_rx8 scenario ap_saturation (every bit at 127 with the largest gain_A code at noise code 16,384 and at 65,535), llr testbench (counter-hypotheses at the saturated metric), model self-tests
   * - AP-2
     - Channel evidence +40 with L_A = +127 gives 127 - 127 = 0 when the
       a priori value is subtracted after saturation, and a gain_A at half
       the inverse LLR gain with L_A = +100 and no channel evidence gives
       -50 where 0 is right.
     - high
     - The extrinsic value is formed in metric units before scaling and
       saturation, as the distance difference minus s times the penalty
       that the tree applied.
     - top and top_rx8 scenario ap_saturation (saturating a posteriori values, damped gain_A), llr testbench (the two cases of this row), model self-tests
   * - AP-3
     - The host sets the enable and commits, then presents the replay's
       PPDU-start beat and a priori beat 0. The a priori TREADY follows the
       active enable, which is still clear, so the join waits forever.
     - high
     - Each data beat joins an a priori beat when the enable that applies
       to it is set, including the one its own PPDU start applies, and the
       a priori TREADY also follows the shadow enable while a commit is
       pending.
     - top and top_rx8 scenario ap_enable_switch (enable switched at PPDU starts, a priori beat before, with and after its data beat, while frozen), ingress_apriori testbench, regs testbench
   * - AP-4
     - Symbol n's a priori stream has 4,096 beats and no TLAST. Realigning
       on the next TLAST drops all of symbol n+1's a priori beats and
       shifts every later symbol by one.
     - medium
     - First a start bit with realignment on the next start bit, now the
       pairing by tag of AP-7, under which a missing TLAST changes nothing
       and missing beats cost only their own tones.
     - top and top_rx8 scenario ap_framing (a priori beats missing at the end and at the start of symbols, repeated and late beats, a stream that ends with TLAST before its data, each followed by symbols that join their own beats), ingress_apriori testbench
   * - AP-5
     - 4x4 QPSK with 16 parents whose nearest symbol disagrees with
       L_A = +127: each list is a heavy nearest child and a light sibling,
       so the merge keeps eight heavy children and drops light ones.
     - medium
     - The nearest symbol is a one-element ray, and each list emits the
       least of the nearest symbol and the two ray fronts.
     - top and top_rx8 scenario ap_strong, kbest testbench (BPSK and QPSK lists with strong disagreeing a priori values give exactly the K least children), model self-tests, ``make accuracy`` cases ``ap_qam16`` and ``ap_qam64`` (a posteriori bit error rate within 10 percent of float K-best)

The team's specification of the a priori input (the interface chapter and
the formats of the numerics and tree chapters) was then given, with the
requirements and the plan, to a second reviewer who had no part in it,
before the units were joined at the top. Its findings are AP-6 to AP-14.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AP-6
     - A data start beat is accepted before its a priori beat (its beat is
       owed). When a priori beat 0 arrives, the owed settlement and tone 1
       both take the head in one cycle, so the symbol is shifted by one
       tone or zeroed.
     - high
     - First an owed beat that held the later tones, now the pairing by tag
       of AP-7: a start beat is refused in its first cycle until its tag is
       known, and a start inside a symbol gives its tone 0 zero bytes
       without a head, so no beat is owed.
     - ingress_apriori testbench (stray_start, short_data, every case with the a priori source early, level and late)
   * - AP-7
     - A data symbol without its start bit, or a stray data start inside a
       symbol, leaves every later data symbol paired with the next a priori
       symbol, with no further event.
     - high
     - The sender drives the symbol and PPDU numbers on every data beat,
       and every a priori beat carries the tag of its data beat (PPDU,
       symbol and tone). Each data beat is joined with the a priori beat of
       its own tag, as given in the interface chapter, *A priori pairing*, so
       a lost or stray start bit costs only the symbols it touches.
     - top and top_rx8 scenario ap_framing (a data symbol without its start bit, a start bit set by mistake, a symbol cut short by the next start, one cut short by TLAST, each followed by symbols that join their own beats and a new PPDU, and the same streams with the a priori source early, level and late), ingress_apriori testbench
   * - AP-8
     - A received point far outside the constellation saturates every
       survivor's metric, so every counter-hypothesis is at the saturated
       value and every bit gets the clip value, where release 1.1 gives
       magnitude 1.
     - high
     - When the best metric is saturated, every bit gets magnitude 1 with
       the best candidate's sign, no clip and no subtraction.
     - llr testbench (tones whose survivors are all at the saturated metric), model self-test llr_with_saturated_best
   * - AP-9
     - A one-cycle output stall freezes hsd_llr while a buffer read is in
       flight. The next address belongs to the following tone, so the held
       tone takes its neighbour's a priori bytes.
     - high
     - The read address follows the freeze: while hsd_llr is frozen it is
       the slot of the tone held in the consuming stage.
     - llr testbench (random freezes against a buffer model that gives read data for one cycle only), top and top_rx8 scenarios ap_enable_switch and ap_late (a priori tones under output stalls)
   * - AP-10
     - After a data framing error the hunt waits for a start beat, but a
       full a priori slice stops the drops, so the data port waits forever.
     - medium
     - First a hunt that dropped heads whenever the enable term held, now
       the pairing by tag of AP-7, which drops a head below the beat
       considered whatever the slice's fill, and a head of an earlier PPDU
       in every cycle.
     - ingress_apriori testbench (extra, old_ppdu_dropped, disabled_with_beats), top and top_rx8 scenario ap_framing
   * - AP-11
     - The PPDU-start beat already waits at the data port when the COMMIT
       write that enables a priori completes. Its readiness was computed
       with the old enable, so it is accepted without its a priori beat and
       raises a framing error on a legal host sequence.
     - low
     - The register block gives the commit pending flag and both enables as
       they stand after the current cycle, and the ingress computes both
       registered TREADYs from them.
     - regs testbench (next-cycle outputs against the model every cycle), ingress_apriori testbench (COMMIT writes completing while a PPDU-start beat waits), top and top_rx8 scenario ap_enable_switch
   * - AP-12
     - The data wait bound of the flow-control chapter has no term for a
       late a priori beat, so a correct design fails the wait check with a
       slow a priori source.
     - low
     - The bound also allows the wait for the a priori beat that the data
       beat needs.
     - top testbench wait check, scenario ap_late (a priori stream 300 cycles late)
   * - AP-13
     - Whether a saturated path metric raises the overflow event is not
       said, and the general rule of the numerics chapter would make it
       one.
     - low
     - Path-metric saturation is not an overflow event, like distance
       saturation in release 1.1.
     - top and top_rx8 scenario ap_saturation (saturation counter and flag against the model above the unsaturated range)
   * - AP-14
     - With a priori information a correct LLR can disagree in sign with the
       best candidate, a ray's path metric can fall, and a list need not be
       non-decreasing, so three invariants of release 1.1 fail by design.
     - low
     - The sign invariant is restated on the a posteriori value, and the ray
       and list order checks on the Euclidean part or for zero weights.
     - enum, kbest, tree and llr testbenches with random and strong a priori values (restated assertions), enum and kbest proofs

The start-bit framing of AP-4, AP-6 and AP-10 left the pairing shifted after
some framing errors (AP-7). It was replaced by pairing by tag: every data
beat and every a priori beat carries the PPDU number, symbol number and tone
of the data beat it belongs to, and the two streams are joined by equal tags
(interface chapter, *A priori pairing*). A first version derived the data
beats' tags by counting PPDU starts and symbols at the ingress. It was given,
with the requirements and the plan, to a reviewer who had no part in it,
whose findings are AP-15 to AP-22. The counting rules were then dropped and
the tags put on the data port, which the rows below name as the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AP-15
     - The tone-0 beat of symbol 5 is lost, so the next 4,095 beats fall
       outside any symbol and no count sees the symbol. Every later symbol
       of the PPDU takes the a priori symbol before its own, without an
       event.
     - high
     - The data port carries the symbol and PPDU numbers on every beat, and
       a data beat's tag comes from its symbol's start beat, so a lost start
       costs only its own symbol.
     - ingress_apriori testbench (no_start, outside_runs), top and top_rx8 scenario ap_framing
   * - AP-16
     - A stray start bit whose mark and ppdu bits are also set counts as a
       PPDU start, or a PPDU start is lost, so a counted PPDU number is off
       by one for every later PPDU until reset.
     - high
     - The PPDU number is the sender's own, on both ports, and the current
       PPDU follows the data port's field of the last start beat.
     - ingress_apriori testbench (stray_ppdu_start, ppdu_wrap), top and top_rx8 scenario ap_framing
   * - AP-17
     - A start beat delivered twice opens a cut-in symbol of 4,096 beats
       whose counted number is one too high, so the rest of the PPDU is
       shifted.
     - high
     - A cut-in symbol with the fields of the symbol it cuts takes zero
       bytes, and the next start beat carries its own number.
     - ingress_apriori testbench (stray_start, stray_last), top and top_rx8 scenario ap_framing
   * - AP-18
     - The a priori stream of the last PPDU with a priori information lacks
       its last beats, and the next PPDU is committed without it. The last
       data tone waits for a head that never comes, and the commit cannot
       apply behind it, so the block hangs until reset.
     - high
     - TLAST marks the last beat of a PPDU's a priori stream. Once it has
       left the slice, later data beats of that PPDU take zero bytes
       without waiting.
     - ingress_apriori testbench (ppdu_short_long), top and top_rx8 scenario ap_framing
   * - AP-19
     - An a priori stream longer than its data is followed by PPDUs without
       a priori information. Its extra beats stay in the slice because
       drops need the enable term, and after nine such PPDUs the modulo-16
       order takes them as later than the current PPDU.
     - medium
     - A head of an earlier PPDU than the current one is dropped in every
       cycle, whatever the enables.
     - ingress_apriori testbench (disabled_with_beats, old_ppdu_dropped)
   * - AP-20
     - The last symbol of a PPDU loses its tail and TLAST, so the correctly
       framed PPDU start that follows is a cut-in symbol and loses all its
       a priori information.
     - medium
     - A cut-in symbol whose fields differ from the cut symbol's is joined
       by tag from tone 1, and only its tone 0 takes zero bytes.
     - ingress_apriori testbench (short_data, early_and_no_tlast), top and top_rx8 scenario ap_framing
   * - AP-21
     - A ready set is in the other bank and the next set's first beat is
       accepted one cycle before a marked start. With a priori enabled the
       start is refused in its first cycle, no hold applies, the new set
       claims the bank and drops the ready set, so the output differs from
       a priori disabled.
     - medium
     - A marked start that is presented and refused while the a priori
       readiness is false holds the channel claim.
     - ingress_apriori testbench (claim hold cover point), top and top_rx8 scenario ap_enable_switch
   * - AP-22
     - Text of the start-bit framing remained in the reset, counter and
       meeting-request sections. The reduced build's widths, the cost of
       error cases in cycles, the compare of PPDU fields 8 apart and the
       cycle of the current PPDU were not given.
     - low
     - The interface chapter states them.
     - specification only
   * - AP-23
     - PPDU 0 has a priori enabled and a stream that runs past its data (two
       extra tones and a symbol 1 that its data never has), and PPDU 1
       clears the enable. PPDU 1's start drops the two extra beats in the
       slice, but the rest wait at the port because ``o_ap_tready`` follows
       the enable term. When PPDU 10 sets the enable again they are taken as
       later than PPDU 9, and all of PPDU 10 takes zero bytes. When the
       enable returns at PPDU 16 (field 0 again), symbol 1 of the new PPDU 0
       joins the old stream's symbol 1 beat for beat, with no event.
     - high
     - ``o_ap_tready`` no longer depends on the enables. While the enable is
       clear, beats enter the slice, heads of an earlier PPDU are dropped at
       one a cycle and heads of the current or a later PPDU stay, so the
       rest of the stream drains once PPDU 1 has started. The window of
       seven PPDUs now also holds while the enable is clear, so a source
       that presents an enabled PPDU's stream while the data port is more
       than seven PPDUs behind loses those beats as earlier, and that PPDU's
       start then waits as in AP-26.
     - ingress_apriori testbench (long_stream_nine_disabled and
       long_stream_field_reused, with the source keeping the window; reset
       in traffic, with the a priori beat taken in the first cycle after
       reset), top-level ``ap_framing`` (a long stream through nine
       disabled PPDUs) and ``ap_late_reset`` (the first-cycle beat), and the
       top-level check ``a_ap_ready_slice``
   * - AP-24
     - PPDU fields 5 and 6 are live PPDUs with the enable clear, and the
       host then replays PPDU 5 with a priori LLRs, tagged 5 on both ports.
       Every a priori beat of the replay is earlier than the current PPDU 6
       and is dropped, and the replay's start waits for a head that no beat
       of its own stream can be, so the data port is held.
     - high
     - The interface chapter defines the PPDU field as the count of PPDU
       starts presented at the data port, a replay included, each 1 above
       the one before modulo 16 whatever PPDU it replays, with symbols
       counted from 0 at every PPDU start. The window of seven PPDUs is
       counted from the current PPDU. A sender that keeps the original
       number loses the replay's a priori information: its start waits on
       an empty slice until the wait limit ends the wait, and the replay
       takes zero bytes with one event a symbol (*Wait limit*).
     - top, top_rx8 and top_reduced scenario ``ap_timeout`` (a replay of PPDU 2's symbol looping while PPDU 3's start waits, which times out)
   * - AP-25
     - The a priori source sets TLAST on the last tone of every symbol, as
       on the LLR port, or at the end of every transfer. Whether symbol 1's
       first beat is in the slice when the data reaches symbol 1 decides
       between zero bytes and a join, so the outcome depends on when the a
       priori beats arrive.
     - medium
     - The A priori port section says that TLAST is set once in a PPDU's
       stream, on its last beat, unlike the LLR port's TLAST. The misuse
       still gives timing-dependent outcomes and is not flagged as such.
     - specification only
   * - AP-26
     - Replays of PPDUs 4 and 5 run under one enable, and the host sends no
       a priori beat for PPDU 5. The empty slice after PPDU 4's TLAST does
       not decide PPDU 5's start, which waits with a channel set's first
       beat behind it until a beat of a later PPDU within the window
       arrives, or for ever.
     - medium
     - The interface chapter requires at least one a priori beat for every
       PPDU whose enable is set, and gives the smallest stream (one beat of
       symbol 0, tone 0, TKEEP low, TLAST set) with its outcome: zero bytes
       on every tone and one event in every symbol. A sender that sends no
       beat holds the data port for the wait limit of 1,024 x (AP_WAIT + 1)
       cycles, after which the PPDU takes zero bytes with one event a
       symbol and the port flushes until software arms it again.
     - top, top_rx8 and top_reduced scenario ``ap_timeout`` (PPDU 3 without a priori stream times out at 1,024 cycles), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-27
     - PPDU 0 symbol 2 is cut after four tones by the start of symbol 1,
       in this order on both ports, with the data port idle before the
       cut-in start. While it is idle, symbol 1's beats are dropped as below
       the next tone of the open symbol 2, so how many tones of the cut-in
       symbol are joined depends on when the a priori beats arrive (12 and
       17 joins in two runs of the reduced build).
     - low
     - A cut-in start whose PPDU and symbol fields are not above those of
       the symbol it cuts (equal, or below with the PPDU field compared
       modulo 16) gives zero bytes on every tone of the cut-in symbol, with
       one event. Only a cut-in symbol above the one it cuts is joined from
       tone 1, which narrows the fix of AP-20.
     - ingress_apriori testbench (lower_cut_in: 12 joins and 1 event in
       every timing, earlier_ppdu_cut_in, stray_start, short_data) and
       top-level ``ap_framing`` (a cut-in symbol numbered below the one it
       cuts)
   * - AP-28
     - The block is reset while the a priori source presents a beat of
       PPDU 2. The host restarts its count at 0 and sets the enable. The cut
       stream's beats are later than the current PPDU 0, so PPDUs 0 and 1
       take zero bytes with events, and the new PPDU 2 joins the cut stream's
       beats of equal tags without an event.
     - low
     - Reset leaves the a priori port flushing: every beat it takes is
       discarded until a COMMIT write with AP_ENABLE set in the shadow
       register arms it, and software stops the cut stream at its source
       before that write. No beat of the cut stream can enter the slice.
     - top scenario ``ap_late_reset`` and ``ap_timeout`` (beats after reset taken and discarded, arming by AP_ARM), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-29
     - A start whose PPDU field lies before the current PPDU finds a head
       with its own tag. The decision table gives a join and the drop rule
       drops the head, and the text does not say which wins.
     - low
     - The decision table is taken in order and lists the drop of a head of
       an earlier PPDU first.
     - specification only
   * - AP-30
     - The reduced build's a priori and LLR ports are narrower (64 data
       bits, 8 TKEEP bits) and its LLR TUSER fields lie at other bits
       (8-bit tone), but the port tables give only the shipped build's.
     - low
     - The port and LLR TUSER tables give the reduced build's widths and
       bit positions, taken from the build package.
     - specification only

A priori wait limit
-------------------

The wait limit and the flushing of the a priori port (*Interface*, *Wait
limit* and *Flushing and arming*) bound the hold of AP-24 and AP-26 and end
the silent join of AP-28. Their first text was given, with the requirements
and the specification, to a reviewer who had no part in it, before its RTL
was finished. Its findings are AP-31 to AP-44, and each was fixed in the
text before the RTL and the model were completed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AP-31
     - A careful sender whose a priori beat arrives 20,000 cycles after its
       data beat, or an LLR receiver that stalls for 16,384 cycles while a
       beat waits, meets a limit that cannot be switched off and loses the
       rest of the PPDU and later PPDUs, against the requirement that a late
       a priori stream stalls the data port as a slow source would.
     - high
     - AP_WAIT 0 sets no limit, and values 1 to 15 set 2^(n + 9) cycles, up
       to 31 ms. With a limit set, the sender rule bounds how late a
       deciding a priori beat may arrive.
     - ``ap_timeout`` (PPDU 2 joined with no limit), ``ap_framing`` (a stale stream drains with AP_WAIT 0 and no time-out), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-32
     - AP_WAIT resets to 0, which gave the shortest limit, so a driver that
       does not know the field gets a time-out after 1,024 cycles.
     - medium
     - AP_WAIT 0, the reset value, sets no limit.
     - regs testbench (APRIORI reset and read-back), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-33
     - A COMMIT lowers the shadow AP_WAIT below the count of a waiting
       PPDU-start beat, and an equality compare never fires. The count's
       width was not given.
     - high
     - A time-out happens at the end of a cycle in which the count increases
       to a value at or above the limit. The count is 24 bits and stays at
       its largest value.
     - ``ap_timeout`` (PPDU 3's start times out at the AP_WAIT of its pending commit), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-34
     - Stale a priori beats dropped at one a cycle keep the slice from
       being empty, so a count that ran only on an empty slice never ran
       while a looping source sent them.
     - medium
     - The count increases in every cycle whose slice does not decide the
       waiting beat, empty or dropping its head, and a time-out empties the
       slice.
     - ``ap_timeout`` (1,536 stale beats dropped during the wait, time-out exact), ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-35
     - A beat that timed out is still held by an output stall when software
       re-arms the port, and the text gave it both zero bytes and a join.
     - high
     - A beat that timed out takes zero bytes whenever it is accepted, and
       its PPDU stays flushed.
     - ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-36
     - The cycle whose flushing state the first-cycle start readiness reads
       was not given, so a PPDU start after the flush could be accepted
       without a decision.
     - medium
     - The flushing state is taken as in cycle ``c + 1``, like the enables.
     - ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-37
     - A PPDU start accepted just before the arming write leaves that PPDU
       flushed while the source sends its stream. Its heads stayed in the
       slice as the current PPDU and held the next PPDU's start for a whole
       PPDU.
     - medium
     - While the current PPDU is flushed, heads of that PPDU are dropped
       like heads of an earlier PPDU. Which PPDU is the first to be joined
       still depends on when the arming write completes, and software
       tells it from counter 0.
     - model self-test of the flushed PPDU's drops, ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-38
     - Beats of the cut stream queued between the source and the port enter
       the slice after an arming COMMIT, so AP-28's silent join remained and
       software could not check that nothing was in flight.
     - medium
     - The flush ends at the first cycle after the arming write in which no
       a priori beat is presented, and software starts the source once
       STATUS bit 11 reads 0.
     - ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-39
     - A stream presented before the arming write is discarded, against kept
       text of *A priori port* and the expectation of ``ap_late_reset``.
     - medium
     - The kept text holds while the port is not flushing, and the reset
       scenario's expectation follows the flush.
     - every a priori scenario arms by AP_ARM before its first stream, ``ap_late_reset``
   * - AP-40
     - A COMMIT write that should arm the port is refused while the next
       PPDU's commit is pending, so the next PPDU is always lost, and
       re-arming forced a rewrite of the RU table.
     - medium
     - Arming is CTRL bit 1 AP_ARM, taken while a commit is pending and
       independent of the commit.
     - regs testbench (AP_ARM with a commit pending, refused with COMMIT), ``ap_timeout`` (the refused CTRL write)
   * - AP-41
     - Read literally, every COMMIT with AP_ENABLE set ended joins until the
       next PPDU start.
     - low
     - A COMMIT write no longer arms, and an AP_ARM write while the port is
       not flushing has no effect.
     - specification only
   * - AP-42
     - A time-out in the cycle of reset, the last beat to leave the slice
       at a time-out, and the enables that decide a refused beat's need were
       not given.
     - low
     - Reset wins, beats emptied by a time-out do not count as leaving, and
       the count takes the enables of its own cycle.
     - specification only
   * - AP-43
     - The 4,097-cycle symbol rule and the first-cycle refusal ignored the
       flush.
     - low
     - Both now hold while the port is not flushing.
     - ingress_apriori testbench (time-out and arming cases against its cycle reference)
   * - AP-44
     - The register header, the flow-control chapter and the README were
       stale, and a time-out could not be told from an ordinary a priori
       framing event.
     - low
     - IRQ_STATUS bit 6 flags a time-out, and the header and chapters
       follow the change.
     - regs testbench (IRQ bit 6), ``ap_timeout`` (IRQ_STATUS bits 5 and 6, STATUS bit 11)

Data slice at full rate
-----------------------

The data slice that lets start beats pass at one a cycle with a priori
information in use (*Interface*, *Data port* and *A priori pairing*) was
given, with the requirements and the specification, to a reviewer who had
no part in it. Its findings are AP-45 to AP-53, and each was fixed in the
text and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AP-45
     - A marked start refused because the data slice is full does not hold
       the channel claim, so a set that reaches the channel head in that
       cycle takes the bank of a ready midamble set, as in AP-21.
     - medium
     - A marked start that is presented and refused holds the claim,
       whatever the reason.
     - ingress_apriori testbench (claim hold checked in every cycle, case ``swap_behind_tail``)
   * - AP-46
     - A tone queued in the data slice behind a tone that waits for its a
       priori beat leaves later than one cycle after its own input beats, for
       example a PPDU start whose commit clears AP_ENABLE, or tone 1 behind
       tone 0 of a one-beat stream that arrives late.
     - medium
     - The data TREADY takes a head term: a beat is accepted only while the
       head of the next cycle will be decided in it. The slice holds one
       tone, and every tone leaves in the first cycle after its input cycle
       that does not follow a stall.
     - ingress_apriori testbench (decision cycle of every head, full-rate run), formal ``latency:prove`` from the leave of the data slice
   * - AP-47
     - A PPDU-start head whose need changes by a COMMIT write while it waits
       has no input cycle, so its presentation cycle cannot be predicted.
     - medium
     - Its input cycle is the later of the cycle the write completes and
       the cycle of the a priori beat that then decides it.
     - ingress_apriori testbench (leave checked in every cycle, case ``limit_lowered``)
   * - AP-48
     - A PPDU start taken at the port while the tone ahead waits applies a
       COMMIT written after its handshake.
     - medium
     - With the head term a start is taken only in a cycle in which the tone
       ahead leaves, so only a write that completes while it waits at the
       port, in its accepting cycle or while it waits for its own a priori
       beat applies to it.
     - ingress_apriori testbench (commits while idle, before the start, while it waits at the port, at the head and in the cycle it leaves)
   * - AP-49
     - A zeroed cut-in symbol cut short by a start above it left the flag
       set, so the later symbol lost its a priori information.
     - medium
     - Every start that leaves loads the flag, and both chapters say so.
     - ingress_apriori testbench (case ``zeroed_then_above_cut_in``)
   * - AP-50
     - An a priori beat accepted in the last cycle of the limit is seen one
       cycle later and is discarded by the time-out.
     - medium
     - The bound is stated as ``h + limit - 2``.
     - ingress_apriori testbench (cases ``ap_beat_at_limit`` and ``ap_beat_after_limit``)
   * - AP-51
     - The latency proof and the verification texts still measured from the
       acceptance of the data beat.
     - medium
     - The latency proof takes the leave of the data slice as its input
       event. The top-level checks follow the input cycle of each tone.
     - formal ``latency:prove``, top-level checks not yet covered
   * - AP-52
     - Several statements in the changed chapters were stale or false (the
       drain rate of a surplus stream, the a priori TREADY while flushing,
       the FIFO paragraph, the read-path table and the tag line depth).
     - low
     - The texts follow the design.
     - specification only
   * - AP-53
     - With AP_WAIT 0 a tone that waits for good also stops the channel port
       through the claim hold, which the text did not say.
     - low
     - The misframed-case table says so.
     - specification only
