Flow control
============

The detection pipeline has no handshake between its stages. Backpressure at
the LLR port is handled by freezing the whole pipeline at once, a fixed number
of cycles after the stall, and by an egress FIFO that absorbs the beats that
leave the pipeline while the freeze is on its way. Every tone therefore keeps
its slot in the pipeline, and the latency rule of the *Interface* chapter
holds exactly under any pattern of ``i_llr_tready``.

Stall and freeze
----------------

A stall is a cycle in which ``o_llr_tvalid`` is high and ``i_llr_tready`` is
low. hsd_egress reports it combinationally on ``o_stall``, and hsd_timing
registers it. For a stall in cycle ``c``:

* hsd_ingress takes ``o_stall`` into both of its TREADY registers, so
  ``o_data_tready`` and ``o_ap_tready`` are low in cycle ``c + 1``, and
  ``o_stall_r`` is high in that cycle, in which no tone leaves the data
  slice,
* every frozen stage holds its contents in cycle ``c + 4`` (``FREEZE_DELAY``),
* hsd_egress pushes nothing into its FIFO in cycle ``c + 4``.

The frozen stages are the ingress boundary register, hsd_rotate, the tree
levels and hsd_llr. The data slice and the three ingress stages between it
and the boundary never freeze. The slot left empty in cycle ``c + 1``
reaches the front of the boundary in cycle ``c + 4``, so the freeze only
ever holds back an empty slot there,
and the channel-store read result in that slot is never lost or repeated. A
receiver that holds ``i_llr_tready`` low while ``o_llr_tvalid`` is low causes
no stall.

The freeze leaves hsd_timing through a register tree. The stall register feeds
one shared register, which feeds one pair of registers per consumer group, so
each group gets its own copy with a fanout of its own. A unit can replicate
its copy further inside.

.. list-table::
   :header-rows: 1

   * - output
     - consumer
   * - ``o_stall_r``
     - data slice, no tone leaves in the cycle
   * - ``o_freeze_ingress``
     - ingress boundary register
   * - ``o_freeze_rotate``
     - hsd_rotate
   * - ``o_freeze_tree[l]``
     - tree level ``l`` (hsd_enum and hsd_kbest)
   * - ``o_freeze_llr``
     - hsd_llr
   * - ``o_freeze_egress``
     - egress FIFO push

All copies carry the same value in every cycle.

Tag delay line
--------------

The ingress boundary presents a ``tone_tag_t`` and its valid bit together with
the tone job. hsd_timing delays both by ``ROTATE_DEPTH + N_LEVEL *
LEVEL_DEPTH + LLR_DEPTH`` stages (354 in the shipped build), so the tag
reaches hsd_egress in the same cycle as the tone's LLR beat from hsd_llr. The
line is split into one segment per unit, and each segment has its own freeze
copy. Its stages hold under the same freeze as the data path. The valid bits
are reset, the tag bits are not.

Egress slot FIFO
----------------

hsd_egress holds a FIFO of ``EGRESS_FIFO_DEPTH`` (five) slots and an output
register that drives the LLR port. A slot is either a beat or empty, and the
FIFO stores both kinds:

* a slot is pushed in every cycle in which ``o_freeze_egress`` is low,
* a slot is popped into the output register in every cycle without a stall,
* an empty slot in the output register leaves ``o_llr_tvalid`` low.

Reset leaves one empty slot in the FIFO and an empty output register. The
occupancy at the start of a cycle is then one plus the number of stalls in the
four cycles before it, because each stall removes one pop at once and one push
four cycles later. It stays between one and five, so the FIFO never overflows
and a pop always finds a slot. A beat that leaves hsd_llr in cycle ``T`` is
presented in cycle ``T + 2`` when no stall intervenes (``EGRESS_DEPTH``).

A tone that leaves the data slice in cycle ``e`` is therefore presented in
cycle ``e + L - 1 + S``, where ``S`` is the number of stalls in cycles ``e``
to ``e + L - 2 + S``. Tones keep their spacing from the data slice on, and a
stall delays only the tones that have left the slice when it occurs. The
rule from the input cycles of a tone is given in the *Interface* chapter,
*Timing at the ports*.

The output register changes only when no stall is in progress, so TVALID and
the payload stay stable until the beat is accepted. ``o_llr_tvalid`` is forced
low while ``i_rst_n`` is low.

Lane packing
^^^^^^^^^^^^

A TKEEP bit is set only where hsd_llr keeps the byte, the lane is valid in the
tag and the tone is not skipped. Bytes with a clear TKEEP bit go out as zero.
The TUSER fields come from the tag as listed in the *Interface* chapter, and
``o_llr_tlast`` is the tag's last-tone bit.

Deadline timers
---------------

hsd_timing checks the deadline of every symbol with four timers that form a
FIFO, because symbols leave in the order in which they arrive.

A symbol starts when its first tone leaves the data slice in cycle ``t0``
(``i_symbol_start``). One cycle later hsd_timing samples ``i_deadline``, which
is the active deadline ``D`` from hsd_regs. This is the value that applies to a
tone that leaves in ``t0``, including a commit applied by that same tone. A deadline
of 0 takes no timer. Otherwise the symbol claims the next free timer, which
stores its expiry cycle ``t0 + D``.

A symbol ends at the output when its TLAST beat is accepted. A symbol cut
short by a framing error has no TLAST beat and ends when the first beat of
the next symbol is accepted. One accepted beat can end two symbols in this
way. Every symbol, timed or not, has a sequence number, so a symbol without a
timer never stops another symbol's timer.

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - the symbol ends in cycle ``t0 + D`` or earlier
     - no event, the timer is freed
   * - the symbol has not ended by cycle ``t0 + D``
     - ``o_deadline_miss`` is high in cycle ``t0 + D + 2``, or, while pulses
       of earlier misses are still due then, in the cycle after the last of
       them, and the timer stays until the symbol ends
   * - four timed symbols are still in flight when a symbol claims a timer
     - ``o_timer_overflow`` is high in cycle ``t0 + 2``, the symbol is not
       timed
   * - several deadlines pass in one cycle
     - one ``o_deadline_miss`` pulse per deadline, the first in the cycle
       given above and each further one a cycle later

A symbol that ends in cycle ``t0`` frees its timer in time for a symbol that
starts in that cycle. With framed traffic at most two symbols are in flight,
so the overflow can occur only after framing errors.

Events
------

Events are one-cycle pulses. The output-side events come from hsd_egress in
the cycle in which the beat is accepted, and the input-side events come from
hsd_ingress in the cycle of their event point. hsd_regs counts and flags them
in the cycle in which they arrive. A counter restart and an event in the same
cycle count toward the new PPDU.

.. list-table::
   :header-rows: 1

   * - event
     - source
     - cycle
   * - tone out
     - hsd_egress
     - an LLR beat accepted
   * - saturation, clip
     - hsd_egress
     - an LLR beat of a tone with a saturated or clipped LLR accepted
   * - PPDU-start tone out
     - hsd_egress
     - the LLR beat with the PPDU TUSER bit accepted
   * - symbol first out, symbol last out
     - hsd_egress
     - an LLR beat of tone 0, or with TLAST, accepted
   * - deadline miss, timer overflow
     - hsd_timing
     - as in the table of the deadline timers
   * - PPDU start, symbol start, swap, data framing error, missing
       channel, a priori framing error
     - hsd_ingress
     - the cycle in which the tone that causes them leaves the data slice
   * - a priori time-out
     - hsd_ingress
     - the cycle of the time-out
   * - channel set, channel framing error
     - hsd_ingress
     - the cycle given in the *Interface* chapter, *Timing at the ports*,
       while the channel beat is at the head of the slice

A commit is applied in the cycle in which ``i_ppdu_start_accept`` is high,
which is the cycle in which the PPDU-start tone leaves the data slice, so
the new gain, clip value, deadline and RU copy appear on the outputs of
hsd_regs one cycle later. hsd_ingress samples them one cycle after the tone
leaves, which gives the PPDU-start tone the committed values. The swap that
a marked start makes at the port is counted from the swap flag that travels
with the tone, not from the store's swap, so it counts toward the PPDU of
its tone.

Data slice and a priori port
----------------------------

hsd_ingress_data frames the data port and keeps the data slice. hsd_ingress_apriori
keeps the a priori slice, decides the data head and counts the wait, and
hsd_ingress_pairing holds the state of the pairing that changes when a tone
leaves. hsd_ingress_front holds the three stages from the data slice to the
boundary.

Data slice
^^^^^^^^^^

Every beat accepted inside a symbol is written into the data head register
with its samples and the results of the port: tone index, start, PPDU start,
cut-in start (a start inside an open symbol), last tone, output symbol
count, phase and slope, bank, channel, the tag of the pairing, and the data
framing error, missing-channel and swap flags. The head is a register, so
the pairing compares it with the a priori slice without logic in front.

.. list-table::
   :header-rows: 1

   * - signal
     - value in cycle ``c``
   * - leave
     - head valid, ``o_stall_r`` low, and the head decided
   * - ``o_data_tready`` register
     - no stall, no backlog, the data readiness, and the head term
   * - claim hold
     - the refused-for-pair hold of ``c - 1``, or a marked start presented
       and refused in ``c``

The data readiness is the registered channel-pair readiness of the data
port, unchanged. The head term comes from hsd_ingress_apriori as
``o_ready_next``, described below.

A priori slice
^^^^^^^^^^^^^^

The a priori slice holds two entries. A byte whose TKEEP bit is low is
stored as zero, so an entry holds the bytes as they are used, with the
beat's tag from TUSER and its TLAST. The tag and TLAST of the last beat to
leave are kept beside the slice. Reset empties the slice, forgets that beat
and leaves the port flushing.

``o_ap_tready`` in cycle ``c + 1`` is high exactly when ``i_rst_n`` is high
in ``c + 1``, the slice holds fewer than two beats after the events of
``c`` and ``c`` is not a stall. Its register resets to 1 and does not follow
the enables, so beats enter the slice while a priori information is off and
heads of earlier PPDUs drain through it. A beat taken while the port is
flushing is discarded and does not enter the slice.

hsd_ingress_tag_compare orders one tag against the tag of the data head and
against the current PPDU. It gives "below", "equal", "below within the PPDU
of the head", "earlier than the current PPDU" and "in the current PPDU".
Both operands are registers, the PPDU fields are compared as a 4-bit
difference whose top bit marks an earlier field, and two PPDU fields 8
apart are each 8 above the other, so the order is taken from the entry's
side. Three instances run side by side, on the two entries and on the last
beat to leave.

Decisions
^^^^^^^^^

hsd_ingress_pairing classifies the data head in every cycle:

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - enable
     - the shadow enable for a PPDU start while a commit is pending, the
       active one otherwise
   * - need
     - the enable is set, and the head is not a cut-in start, not a tone of
       a zeroed cut-in symbol, not flushed and has not timed out

hsd_ingress_apriori then decides the cycle from the compares of both
entries:

.. list-table::
   :header-rows: 1

   * - decision
     - condition
   * - drop of the first entry
     - the entry is old, or the head needs a beat and the entry is below it
   * - drop of the second entry
     - the first entry is dropped and the same holds for the second
   * - decided
     - the head needs no beat, or an entry stays (it is at or above the
       head), or none stays and the last beat out after the drops had TLAST
       and lies below the head within its PPDU
   * - join
     - the head leaves, needs a beat and the entry that stays equals it
   * - zero bytes
     - a head whose enable is set leaves and is not joined

An entry is old when it is earlier than the current PPDU, or when the
current PPDU is flushed and the entry belongs to it. The slice shifts by
the number of entries that leave (up to two), and the beat taken at the
port fills the first free entry. A flag records that the open data symbol
has raised its a priori framing event. Every start that leaves clears it,
and the event is raised at the first tone of a symbol that leaves with zero
bytes and sets it.

When a start leaves, hsd_ingress_pairing takes its PPDU and symbol fields,
and its PPDU field becomes the current PPDU. Every start that leaves also
loads the flag of a zeroed cut-in symbol: it is set for a cut-in start whose
fields are not above the held ones and cleared for any other start. A last
tone that leaves clears it too.

The decision of the cycle starts at the data head and the a priori
entries, all registers, runs through the compares and the drop and stay
selection, and ends at the leave signal, which is ANDed with ``o_stall_r``
and drives the pops of both slices and the load of the first front stage.

Head term
^^^^^^^^^

The head term decides in cycle ``c`` whether the head of ``c + 1`` will be
decided in ``c + 1``. That head is the head of ``c`` when it does not leave,
or else the tone accepted at the port in ``c``, whose tag is that of the
port's start fields or of the open symbol with the port's tone count. Both
candidates are compared in parallel, each against every place an entry of
the next a priori slice can come from: the two entries, the beat at the a
priori port and the last beat to leave. The current PPDU of ``c + 1`` is
the head's PPDU field when a start leaves in ``c``, and the PPDU fields of
those places are also compared with it. The entries of the next slice
follow from the count, the pops and the push of ``c``, and they select
single bits of the compares, so the rules of *Decisions* are applied a
cycle ahead without a compare behind a multiplexer.

hsd_regs gives the register values after cycle ``c`` as
``o_ap_enable_next``, ``o_ap_enable_shadow_next`` and
``o_commit_pending_next``, which are combinational from its inputs of ``c``
(``i_ppdu_start_accept`` among them) and its registers. The need of the
next head is computed from them and from the flushing, flushed-PPDU,
zeroed cut-in and timed-out flags after ``c`` without its time-out. A
time-out in ``c`` leaves its head in place with no need for a beat, so the
time-out is ORed into the term. The longest path to the data TREADY
register runs from the leave of ``c`` through the candidate and entry
selection to the decision of the next head. ``i_data_tuser``,
``i_ap_tuser`` and ``i_ap_tlast`` reach it through the compares, but no
output. Assertions check in every cycle that the term matches the decision
of the next cycle, both ways.

Wait limit and flushing
^^^^^^^^^^^^^^^^^^^^^^^

hsd_ingress_pairing holds four flags. The flushing and flushed-PPDU flags
are set by reset and by a time-out. The arming flag is set in a flushing
cycle in which hsd_regs raises ``o_ap_arm`` and cleared when the flush ends.
The flush ends at the end of a cycle in which the port is flushing, either
``o_ap_arm`` or the arming flag is high, and ``i_ap_tvalid`` is low. A
time-out cannot meet the end of a flush, because no head needs a beat while
the port is flushing. ``o_ap_arm`` while the port is not flushing is
ignored. The flushed-PPDU flag is cleared when a PPDU start leaves the data
slice while the port is not flushing, unless that tone timed out. The
timed-out flag is set by a time-out and cleared when the head leaves. A head
that carries it needs no beat, so it takes zero bytes.

A head is flushed when the port is flushing, or when the flushed-PPDU flag
is set and the head is not a PPDU start. A flushed head needs no beat, so it
takes zero bytes without the slice and never drops an entry below it, and
the event rule gives its symbol one event. The flushing flag reaches STATUS
bit 11 as ``o_ap_flushing``.

``o_ap_arm`` is high in the cycle in which a CTRL write with AP_ARM set
completes. A CTRL write that also sets COMMIT while a commit is pending is
refused, so it does not raise ``o_ap_arm``. The time-out reaches IRQ_STATUS
bit 6 as ``o_ap_time_out``.

The wait count is a 24-bit register in hsd_ingress_apriori. It is cleared
when a tone leaves the data slice and steps by one in a cycle in which the
head needs a beat and is not decided. It saturates at its largest value. A
time-out is a step from a count at or above ``limit - 1``, where the limit
is 2^(AP_WAIT + 9), with the shadow AP_WAIT for a PPDU-start head while a
commit is pending and the active one otherwise. AP_WAIT 0 never times out.
A step from the saturated count counts as reaching 2^24, so AP_WAIT 15 still
times out. The compare against ``limit - 1`` takes the count and the two
AP_WAIT registers only. A time-out empties the slice at the end of its
cycle, a beat pushed in that cycle included. Entries dropped in that cycle
still count as the last beat to leave, and the emptied ones do not.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - use
   * - ``o_ap_wait``, ``o_ap_wait_shadow``
     - hsd_regs
     - AP_WAIT of the active and the shadow register
   * - ``o_ap_arm``
     - hsd_regs
     - a completed CTRL write with AP_ARM set
   * - ``o_ap_flushing``
     - hsd_ingress
     - the flushing flag, read as STATUS bit 11
   * - ``o_ap_time_out``
     - hsd_ingress
     - a time-out, sets IRQ_STATUS bit 6

Slots and the a priori buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every tone that leaves the data slice takes a slot, the count of tones that
left modulo 512 (reset to 0). Beats dropped by data framing take none. The
tone job carries its bytes (zero when not joined), its slot, and the active
gain_A, which is sampled one cycle after the tone leaves like the LLR gain.
One cycle after the tone leaves, stage 1 writes the bytes into the a priori
buffer at the slot, for every tone.

hsd_apriori_buffer holds 512 slots of ``AP_TDATA_W`` bits in the 1R1W RAM
wrapper ``hsd_ram_1r1w``, which tiles 128 x 64 register-file macros: 4 x 6
macros on the 4-chain and 8-chain builds, 4 x 1 on the reduced build. The
read data of a slot read in cycle ``c`` is valid in ``c + 1`` only, because
the macros do not hold their output, and the row of the last read selects
the output. A slot must not be read and written in the same cycle. A slot
is written again 512 tones later, which is after its tone has left.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``i_write``, ``i_write_slot``, ``i_write_data``
     - in
     - write of a tone's bytes, from ``o_ap_write``, ``o_ap_write_slot`` and
       ``o_ap_write_data`` of hsd_ingress
   * - ``i_read``, ``i_read_slot``
     - in
     - read request, from ``o_ap_read`` and ``o_ap_read_slot`` of hsd_llr
   * - ``o_read_data``
     - out
     - bytes of the slot read in the cycle before, to ``i_ap_read_data`` of
       hsd_llr

The testbench ``dv/tb/ingress_apriori`` drives hsd_ingress_data at 8 tones
a symbol, with both channel banks holding a set so that every tone has
channel and every PPDU start swaps, a stand-in of the register rules that
gives the next register values, output stalls and a backlog stand-in that
refuses beats at random. It has two references of its own, both written
from the *Interface* chapter. A cycle reference keeps the data head, the a
priori slice, the last beat to leave it and the pairing state, and checks
in every cycle both TREADYs, the claim hold, the swap, the leave (through
the a priori buffer write one cycle later), the bytes and slot of the tone
that left, the pair read of every even tone two cycles after it leaves, the
symbol, PPDU-start, swap and a priori framing events,
``o_time_out`` and ``o_flushing``. It also checks that every head is
decided in the first cycle in which it is the head and the a priori beat
that decides it is in the slice, or in the cycle after its time-out. An
order reference names, for every data beat, the a priori beat it joins or
zero bytes and the event, from the order of the two streams alone. Each
directed case is run three times from reset, with the a priori source
early, level and late, and with output stalls in the level and late runs
where the case does not time a beat to a cycle. The three runs must give
the same list of outcomes, which must also match the joins and events
worked out by hand for the case. The cases are well-framed PPDUs, every row
of the misframed cases (missing, repeated, earlier, swapped, passed and
extra a priori beats, PPDU streams shorter than their data with and without
TLAST and longer than their data, a data symbol without its start bit, runs
outside a symbol, stray starts with and without TLAST and with mark and
ppdu, a short data symbol cut by the next start, early and missing TLAST, a
one-beat PPDU-start symbol), six PPDUs with the enable clear while the next
enabled PPDU's beats wait seven PPDUs ahead, beats of a disabled PPDU, the
rest of a long stream dropped with the enable clear, a start whose PPDU
field lies before the current PPDU, enables switched at PPDU starts by
commits made while idle, in the cycle before the start is presented, while
it waits at the port and in the cycle it leaves, and twenty PPDUs past PPDU
field 15. Four cases cover the decision of one cycle: a stale beat ahead of
the own beat, two stale beats, a stale beat ahead of a beat above the head,
and a zeroed cut-in symbol cut short by a start above it. One case holds
back the a priori beat of the last tone of a PPDU, so the marked start of
the next PPDU waits at the port and holds the claims. A full-rate run with
the a priori source ahead and a data beat in every cycle checks that no
start is refused, that symbols start every 8 cycles and that tones leave
one a cycle. The host sets AP_ARM with every COMMIT it writes and, in one
case, alone. The a priori source of every case holds its beats until the
flush has ended, as software does when it waits for STATUS bit 11. Fifteen
directed cases cover the wait limit and the flush: a PPDU without a priori
beats that times out after 1,024 head cycles with AP_WAIT 1 and after 2,048
with AP_WAIT 2, a start that applies a commit and takes AP_WAIT 1 from the
shadow register, a stream that stops without TLAST inside a symbol, a wait
in which output stalls hold the head for 1,500 cycles, the start's own a
priori beat taken in cycle ``h + limit - 2`` (no time-out) and in
``h + limit - 1`` (time-out), a wait of 5,000 cycles with AP_WAIT 0 that ends
in a join, a commit written while a start waits 1,500 cycles at the head
that lowers the limit below the count, a wait in which 1,300 surplus beats
of the previous PPDU are dropped (a time-out empties the slice with a beat
taken in the same cycle, and the rest of the stream delays the end of the
flush), a timed-out start held by stalls across an AP_ARM write whose
PPDU's beats are then dropped as heads of the flushed PPDU, a stream cut by
the reset that is presented and discarded before the arming write, a PPDU
start that leaves in the cycle of the arming write, an arming write in the
cycle of a time-out, and a symbol start that times out after an old stream
has kept the port busy across the first arming write. Each checks the
number of time-outs and, except for the lowered limit, the head cycles up
to the time-out, and every other case checks that no time-out happens. The
run fails unless a time-out takes a beat in its own cycle, an arming write
waits for the port to go idle, a cycle drops a stale beat and joins the own
beat, a cycle drops both entries, a cycle drops a beat and gives zero bytes
from the one behind it, an a priori beat is presented in the cycle after a
stall to a waiting head, and a marked start waits at the data port. Four
random mixes of 48 PPDUs follow, each in the three timings. Two runs reset
the block in PPDU 10 or 11 while both ports present a beat, check that both
beats are taken in the first cycle after reset, the a priori beat
discarded, and then expect the rest of the cut stream to be dropped after
the arming write and a new stream to join. A last run resets the block
after a stream that ended with TLAST and checks that a later symbol of the
same PPDU field waits for its own beats. Beside it, the RAM wrapper alone at 512 x 384,
512 x 64 and 300 x 100 takes random reads and writes of different words in
one cycle against a shadow copy, with the next address already applied when
a read result is checked, and checks that the output is not held through a
cycle without a read.
