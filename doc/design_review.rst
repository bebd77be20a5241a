Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each finding below was
fixed in the plan. A row names its covering test once that test exists and
passes, and says "not yet covered" until then.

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
       a same-cycle swap wins with the channel TREADY low.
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
     - chstore testbench (set starting with its marked symbol, stall at most the QR depth plus 12 cycles)
   * - DR-10
     - Explicit child lists and an unscalable QR give about 1.8 million
       flip-flops and no layout size.
     - high
     - Compact child lists, unit parameters for chains and streams, and a
       reduced layout build.
     - not yet covered
   * - DR-11
     - A record of 53 values at 16 bits does not fit 21 macros of 39 bits.
     - low
     - The record is 856 bits, two records per word fit 44 macros per bank.
     - elaboration check in hsd_chstore, run by make lint and make elab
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
