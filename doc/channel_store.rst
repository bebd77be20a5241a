Channel store
=============

The channel store holds the QR records of two channel sets, one per bank,
while detection reads one of them. Each bank is one RAM wrapper instance
(``hsd_ram_sp``) of 2,048 words. A word holds the records of tones ``2p``
(low half) and ``2p + 1`` (high half) and is tiled onto macros of
2,048 x 39 bits.

.. list-table::
   :header-rows: 1

   * - build
     - record
     - word
     - macros a bank
     - macros in the store
   * - 4-chain
     - 808 bits
     - 1,616 bits
     - 42
     - 84
   * - 8-chain
     - 1,336 bits
     - 2,672 bits
     - 69
     - 138

Elaboration fails if a pair of records no longer fits the macros that the
package budgets for the build (``STORE_MACRO_BUDGET``, 42 and 69). The record's
16-bit noise variance, which the a priori penalty needs, costs one macro a
bank more than release 1.1. The
macros have a single port, so a bank is either read or written in a cycle.
The wrapper takes its enable, write flag and address once per group of
adjacent macro columns (parameter ``GROUPS``, 1 by default), and the store
drives each group from its own registers.

Bank states
-----------

.. list-table::
   :header-rows: 1

   * - code
     - state
     - the bank holds
   * - 0
     - invalid
     - nothing that may serve
   * - 1
     - writing
     - a set whose pairs are not all written, not yet used
   * - 2
     - ready
     - a complete set, not yet used
   * - 3
     - active
     - the complete set that serves detection
   * - 4
     - active writing
     - the set that serves detection while its pairs are still written

The state follows from three facts kept per bank: whether the bank holds a
set that may still serve, the number of its pairs written, and whether it is
the active bank. The active bank is a pointer that is 0 after reset, when
both banks are invalid.

.. list-table::
   :header-rows: 1

   * - event
     - when
     - effect
   * - claim
     - the first beat of a set leaves the channel head
     - the non-active bank becomes writing and its written count is cleared,
       a set it held is dropped
   * - discard
     - a set ends with a wrong length, or a first beat reaches the head
       inside it and does not claim the set's bank in that cycle
     - the set's bank becomes invalid
   * - swap
     - a marked start beat is accepted while the non-active bank is writing
       or ready
     - the non-active bank becomes active and the previously active bank
       becomes invalid
   * - missing channel
     - a marked start beat is accepted while the non-active bank is invalid
     - no change
   * - complete
     - the last pair of the set is written
     - writing becomes ready, active writing becomes active

The previously active bank becomes invalid at a swap because its set has
been used. Were it kept as ready, a later mark without a new set would swap
back to an old channel instead of raising the missing-channel flag.

Events of one cycle apply in the order swap, claim, discard. A claim and a
swap never share a cycle, because a swapping beat holds the claim of a first
beat at the channel head, which then claims the new non-active bank one cycle
later. A discard of the bank claimed in the same cycle is the new set's own
discard (a first beat that also carries TLAST). A set cut short by a first
beat that claims its bank in the same cycle is replaced by the claim, not
discarded.

A tone takes its bank and its channel flag at acceptance from the state
before that cycle's events, except that a marked beat that swaps already
uses the new bank. A tone accepted in the cycle in which its set is
discarded is therefore still detected with its record, which was written
before the tone was accepted. A start has channel only when pair 0 of its
bank is readable, and an odd tone only when its even tone had channel, as
the *Interface* chapter lists under *Channel banks*.

Set identification
------------------

Records reach the store about the QR depth after their beats, so a bank can
receive records of a set that has since been dropped or discarded. Each beat
goes to the QR with a 13-bit tag that the QR returns with the record.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 11:0
     - tone index in the set
   * - 12
     - bank claimed by the set

A record is written only while its set owns the bank. The store counts, per
bank, the claims whose first record (tone 0) has not yet left the QR. While
that count is not zero, every record that arrives for the bank belongs to an
older set and is dropped. When it is zero, a record is kept if the bank is
not invalid. The QR keeps the order of its beats, so this tells the sets
apart without an identifier that could wrap. The count is 9 bits wide and an
assertion checks that it never exceeds 302, the QR depth bound plus two, which
holds because at most one claim is accepted per cycle.

Pair buffer
-----------

The writer keeps the even record of a pair in a register and, when the odd
record arrives, pushes the word with its bank and pair address into a pair
buffer of four entries. The head of the buffer is written in any cycle in
which its bank is not read, since reads take priority on the single port.
Pairs of one set are written in tone order, and each write advances the
written count of its bank. A claim, discard or swap that ends a bank's set
marks that bank's buffered pairs stale, and stale pairs leave the buffer
without being written.

Detection reads one word per pair of tones and the QR completes a pair at
most every other cycle, so with correct framing the buffer holds at most one
pair at the start of a cycle. Data framing errors can make reads of a bank
more frequent, because a start beat inside a symbol restarts the tone count
and tone 0 can then be read in consecutive cycles. To keep the buffer from
overflowing, the data port's TREADY is held low while two or more pairs wait.
Tones already accepted still read: the data head of the ingress and two
tones in the stages behind it. The buffer holds two pairs when the term
rises and gains at most one pair every other cycle, and it writes a pair in
every cycle without a read of the same bank, so it never holds more than
three. This never happens with correct framing, and the testbench
checks that it only follows a data framing error.

Trailing reads
--------------

Detection may read a bank whose set is still being written. Pair ``p`` of a
bank is readable once the bank's written count exceeds ``p``. The data port
decides its TREADY one cycle ahead, from the written counts, bank states and
symbol position after the current cycle's events, so no data input reaches
TREADY in the same cycle. A claim in the current cycle counts as zero pairs
written for the claimed bank, and a pair written in the current cycle is
counted one cycle later. A beat that is presented and refused is the same
beat in the next cycle, so its start and mark bits select the exact test for
it from the second cycle of the wait. In the first cycle of a beat the test
covers every beat that may come: between symbols it needs pair 0 of the
active bank and, when the other bank holds a set, pair 0 of that bank too.

A data beat reads its pair two cycles after it leaves the data slice of
the ingress, which can be long after it was accepted while it waits there
for its a priori beat. A marked start is accepted only in a cycle in which
the tone ahead of it leaves, so no tone waits in the data slice for a bank
that is no longer active. While a marked start is presented and refused,
for any reason, the claim of a first beat at the channel head is held, so
a set cannot take the bank that the start is about to swap in. A set that
claims the old bank one cycle after the last tone of that bank leaves
writes its first record a QR depth later, after that tone's read.

While a beat is refused for its pair, the claim of a first beat at the
channel head is held. The set that the beat waits for therefore keeps its
bank until its pair is written, or until it is cut short and discarded, after
which the beat is accepted without channel. This bounds the wait by the QR
depth plus a few cycles whatever the channel port sends, as the *Interface*
chapter states with the bound ``W``. After a swap to a set that has just
started, tone 0 waits about the QR depth (305 cycles measured behind a
301-cycle QR, 45 behind a 41-cycle QR). A skipped tone waits like any other,
because its odd partner may need the pair.

When the set being read is discarded, its bank becomes invalid and a waiting
beat is accepted in the next cycle as a tone without channel. Such a tone
carries ``no_channel`` in its job and tag and an all-zero record.

Macro controls
--------------

Every macro input except the write data comes straight from a register. The
macros of a bank are split into groups of at most seven adjacent macros (six
groups of the 42 on the 4-chain build, ten of the 69 on the 8-chain build),
and each group has its own copy of
the bank's enable, write flag and address. The copies are loaded one cycle
ahead, from the read that the data front will make in the next cycle
(``i_read_enable_next``, ``i_read_bank_next`` and ``i_read_pair_next``, taken
from its first stage) and from the head of the pair buffer after the current
cycle's events. A read of the bank wins the port. Otherwise the bank is
enabled for a write when the next head is live and belongs to the bank, and
the address is the head's pair.

The group size is set by the load. A macro is 20.3 um wide, so one net to all
42 macros of a bank spans about 850 um and carries 42 pins (about 1,400 um
and 69 pins on the 8-chain build), while a group of seven spans about 140 um
and carries seven at either build. The copies are marked
``dont_touch`` because synthesis would otherwise merge registers of equal
value. Assertions check in every cycle after reset that each copy equals
the enable, write flag and address that the read and buffer state of that
cycle give.

.. list-table::
   :header-rows: 1

   * - store alone, full size, 1,876 ps clock
     - worst slack, ideal wires
     - worst slack, layout estimate
   * - one control register per bank
     - -2,041 ps
     - +152 ps
   * - one copy per group of seven macros
     - +175 ps
     - +151 ps

These figures were measured on the 41-macro bank of release 1.1. With 42
macros the six groups hold seven each, so no copy drives more macros than
before, but the store alone has not been timed again.

Read path and freeze boundary
-----------------------------

The read runs in the front of the data pipeline, whose stages never freeze.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle after the tone leaves the data slice
     - work
   * - 1
     - 1
     - beat, tone, bank, channel flag, a priori bytes and slot registered,
       RU walk, a priori buffer write
   * - 2
     - 2
     - pair read for an even tone with channel, gain, gain_A, clip, RU copy
       validity and RU entry taken
   * - 3
     - 3
     - macro output, odd record held
   * - boundary
     - 4
     - job, tag and record presented, first frozen stage

The pair is read for the even tone only, and only when that tone has
channel. The odd half of the macro output is held in a register of the
front. The odd tone of a pair always leaves the data slice after its even
tone and before the next even tone, so it finds its record in that register
however long the gap between them.

The store's result register is the record field of the boundary register
and the only register on the read path that freezes. An output stall in
cycle ``c`` keeps every tone in the data slice in ``c + 1`` and freezes the
boundary in ``c + 4``. The slot left empty in ``c + 1`` is exactly the one
that reaches the boundary in ``c + 4``, so a freeze only ever meets an empty slot
and no read result is lost or repeated. Assertions check that no valid tone
and no read result reach the boundary in a frozen cycle.

The simulation models of the macros drive noise on their outputs after every
cycle without a read, so logic that relied on a held output would fail the
tests.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``i_claim``
     - in
     - first beat of a set accepted
   * - ``i_discard[1:0]``
     - in
     - the set in each bank is discarded, applied after a claim
   * - ``i_swap_request``
     - in
     - marked start beat accepted
   * - ``o_swap``
     - out
     - the request swaps, because the non-active bank is writing or ready
   * - ``o_claim_bank``, ``o_active_bank``
     - out
     - bank a claim takes, active bank
   * - ``o_bank_live[1:0]``, ``o_pairs_written[1:0]``
     - out
     - per bank, not invalid and pairs written
   * - ``o_bank_state[1:0]``
     - out
     - state codes of the table above
   * - ``o_active_next``, ``o_live_next[1:0]``
     - out
     - active bank and banks not invalid after this cycle's events
   * - ``o_pairs_next[1:0]``
     - out
     - pairs written before this cycle, zero for a bank claimed now
   * - ``i_write_valid``, ``i_write_bank``, ``i_write_tone``,
       ``i_write_record``
     - in
     - record from the QR with its tag
   * - ``o_write_backlog``, ``o_backlog_next``
     - out
     - two or more pairs wait, now and after this cycle, hold the data port
   * - ``i_read_enable``, ``i_read_bank``, ``i_read_pair``
     - in
     - pair read in stage 2
   * - ``i_read_enable_next``, ``i_read_bank_next``, ``i_read_pair_next``
     - in
     - the same read one cycle earlier, for the macro control copies
   * - ``i_result_take``, ``i_result_odd``
     - in
     - stage 3 holds a tone with channel, and its parity
   * - ``i_freeze``
     - in
     - boundary frozen
   * - ``o_record``
     - out
     - record of the boundary tone, zero without channel

Verification
------------

The testbench drives ``hsd_ingress`` and ``hsd_chstore``, wired as in
``hsd_top``, through the ingress ports from a model written from the
interface specification. A fixed-delay stand-in replaces the QR and builds
each record from its beat, so every record names the set and tone it came
from. The model keeps its own channel slice and predicts each tone's job and
tag, the event pulses, the claims and their holds, ``o_ch_tready`` exactly,
the data readiness inside the window that the pair buffer allows, and the
bank states. It checks the tone at the boundary exactly four cycles after
acceptance plus the frozen cycles, and the wait of every data beat against
the bound ``W`` of the *Interface* chapter. It runs at 64 tones behind a 40-cycle and a 300-cycle QR
and at 4,096 tones behind a 300-cycle QR, on the 4-chain build
(``chstore``) and the 8-chain build (``chstore_rx8``), and checks the record
width and the macros a bank against the table above.

.. list-table::
   :header-rows: 1

   * - case
     - covers
   * - set claimed 3 cycles before to 5 cycles after a marked beat, after a
       ready set in the same bank
     - back-to-back sets into one bank, same-cycle claim and swap
   * - set started 2 cycles before its marked symbol
     - stall after a swap to a set in progress
   * - set cut short while its bank is read
     - discard while reading, no-channel tones
   * - one stall at 9 offsets around a symbol boundary with a swap
     - freeze landing 1, 2 and 3 cycles after reads
   * - set claimed 0 to 3 cycles after the previous set of its bank
     - stale pairs in the buffer
   * - start beats in consecutive cycles during a trailing read
     - write backlog
   * - one-beat and short symbols with PPDU starts and a commit
     - RU head entries at PPDU starts
   * - PPDU starts 1 to 4 beats apart and at mixed spacings, each applying a
       commit, and PPDU and plain starts 1 to 4 beats apart without commits,
       on tables whose entry 1 starts at tone 0, where every tone moves to
       the next entry, or whose entries all start at tones 0 to 3
     - RU walk at any spacing of symbol starts, tones that moved on every
       beat before the next start
   * - six sets of 1, 2, 5, 17 and half the QR depth beats at full rate, cut
       by the next first beat or by an early TLAST, while a marked start
       waits
     - bounded data wait, held claims, full slice during a hold
   * - set cut short by the next first beat while a symbol trails it
     - discard under a running symbol
   * - marked start inside a symbol 0 to 5 cycles after a set is claimed
     - swap to a set whose pair 0 is not written, tones 0 and 1 without
       channel
   * - reset in mid-traffic and beats in the first cycle after it, and reset
       while a marked start waits
     - reset
   * - random soak with framing errors, commits, stalls and resets
     - interleavings

A separate check drives the RAM wrapper alone at 256 x 64, 8,192 x 40 and
300 x 20 against a shadow copy. Both run in the two-state and the four-state
simulators, and from a random initial state in the latter.
