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

* hsd_ingress takes ``o_stall`` into its TREADY register, so
  ``o_data_tready`` is low in cycle ``c + 1``, and ``o_stall_r`` is high in
  that cycle,
* every frozen stage holds its contents in cycle ``c + 4`` (``FREEZE_DELAY``),
* hsd_egress pushes nothing into its FIFO in cycle ``c + 4``.

The frozen stages are the ingress boundary register, hsd_rotate, the tree
levels and hsd_llr. The three ingress stages in front of the boundary never
freeze. The slot refused in cycle ``c + 1`` reaches the front of the boundary
in cycle ``c + 4``, so the freeze only ever holds back an empty slot there,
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
     - ingress check that data ``TREADY`` is low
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
LEVEL_DEPTH + LLR_DEPTH`` stages (316 in the shipped build), so the tag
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

A data beat accepted in cycle ``t`` is therefore presented in cycle
``t + L + S``, where ``S`` is the number of stalls in cycles ``t`` to
``t + L + S - 1``. Tones keep their spacing, and a stall delays only the tones
already accepted when it occurs.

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

A symbol starts when its first beat is accepted in cycle ``t0``
(``i_symbol_start``). One cycle later hsd_timing samples ``i_deadline``, which
is the active deadline from hsd_regs. This is the value that applies to a beat
accepted in ``t0``, including a commit applied by that same beat. A deadline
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
     - ``o_deadline_miss`` is high in cycle ``t0 + D + 2``, the timer stays
       until the symbol ends
   * - four timed symbols are still in flight when a symbol claims a timer
     - ``o_timer_overflow`` is high in cycle ``t0 + 2``, the symbol is not
       timed
   * - several deadlines pass in one cycle
     - one ``o_deadline_miss`` pulse per deadline, in consecutive cycles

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
   * - PPDU-start accepted, symbol start, swap, data framing error,
       missing channel
     - hsd_ingress
     - the accepting cycle of the data beat that causes them
   * - channel set, channel framing error
     - hsd_ingress
     - the cycle given in the *Interface* chapter, *Timing at the ports*,
       while the channel beat is at the head of the slice

A commit is applied in the cycle in which ``i_ppdu_start_accept`` is high, so
the new gain, clip value, deadline and RU copy appear on the outputs of
hsd_regs one cycle later. hsd_ingress samples them one cycle after acceptance,
which gives the PPDU-start tone the committed values.

A priori port
-------------

The a priori port feeds a register slice of two entries in hsd_ingress, like
the channel port. A byte whose TKEEP bit is low is stored as zero, so the
slice holds the bytes as they are used. The beat in the first entry is the
head. A joined data beat and its a priori beat leave in the same cycle: the
data beat is accepted at the data port and the head is taken from the slice.

``o_ap_tready`` in cycle ``c + 1`` is high exactly when ``i_rst_n`` is high
in ``c + 1`` and both of these hold in cycle ``c``:

* the slice holds fewer than two beats after the events of ``c``,
* after the APB write, the COMMIT and the PPDU start of ``c``, the active
  enable is set, or a commit is pending and the shadow enable is set.

hsd_regs gives the register values after cycle ``c`` as
``o_ap_enable_next``, ``o_ap_enable_shadow_next`` and
``o_commit_pending_next``, which are combinational from its inputs of ``c``
(``i_ppdu_start_accept`` among them) and its registers. The enable term of
``o_ap_tready`` therefore always matches the registers of its own cycle. It
is low in the first cycle after reset, and it falls in the cycle after a
commit that clears the enable is applied. Beats already in the slice stay
there while both enables are clear.

Framing state
^^^^^^^^^^^^^

The a priori side keeps four flags and the error of a waiting start
(below). Reset clears them all, so the position is 0 and the hunt is clear.

.. list-table::
   :header-rows: 1

   * - flag
     - set while
   * - hunt
     - heads without the start bit are dropped, one a cycle, while an enable
       is set, until a head with the start bit clears the flag and stays
   * - open
     - an a priori symbol has started and its TLAST has not been taken
       (the position of the next beat is not 0)
   * - zero rest
     - the remaining tones of the data symbol use zero bytes
   * - owed
     - a start was accepted before its a priori beat could be taken, see
       *Late start*

With the hunt clear after reset, the first data start whose enable is set
takes the first a priori beat as the first beat of its symbol. A reset in
the middle of an a priori stream therefore costs one error event (a missing
start bit) on the first data symbol, whose tones use zero bytes while the
hunt drops the rest of the unfinished a priori symbol.

A data start whose enable is set and that finds the hunt clear and an open
symbol sets the hunt in the cycle it is first presented, whether or not it
is accepted in that cycle, because it cannot be joined until the hunt has
found a start beat. In that cycle it takes no head. A start beat found by
the hunt is then judged like any head that a start meets with the hunt
clear and no open symbol, so with TLAST it is an early TLAST. The error of
the open symbol is held until the start is accepted and raised then, together
with an error of the head it meets as one event. Every error event of a data
beat is raised in the cycle that beat is accepted, and an owed beat raises
the error of its head in the cycle that head is taken.

Data readiness
^^^^^^^^^^^^^^

The data port's TREADY register also takes the a priori readiness, decided
in cycle ``c`` for cycle ``c + 1`` from the slice and the flags after the
events of ``c`` and from the three register values after ``c``. The new
head may be a beat accepted at the a priori port in ``c``, so
``i_ap_tvalid`` reaches the TREADY register but no output.

In the equations below ``E``, ``S`` and ``P`` are ``o_ap_enable_next``,
``o_ap_enable_shadow_next`` and ``o_commit_pending_next``, ``N`` is the
number of beats in the slice after ``c``, and hunt, open, owed, zero rest
and the head are taken after ``c``.

.. list-table::
   :header-rows: 1

   * - term
     - value
   * - start can be served
     - ``N > 0``, and either the hunt is set and the head has the start
       bit, or neither hunt nor open is set
   * - tone can be served
     - ``N > 0`` and not hunt and not owed
   * - tone needs a beat
     - ``E`` and not zero rest

.. list-table::
   :header-rows: 1

   * - in cycle ``c``
     - the a priori readiness is
   * - a start is presented and refused
     - the start's enable is clear, or a start can be served (the enable is
       ``S`` for a PPDU start while ``P`` is set, and ``E`` otherwise)
   * - another beat is presented and refused, or a symbol is open after
       ``c``
     - no symbol is open after ``c``, or the tone needs no beat, or a tone
       can be served
   * - no beat is refused and no symbol is open after ``c``
     - neither ``E`` nor both ``P`` and ``S`` are set, or a start can be
       served

A COMMIT or APRIORI write that completes in cycle ``c`` is therefore already
seen by the readiness for ``c + 1``, and a PPDU start that is waiting at the
data port, or presented in the next cycle, is joined with its own a priori
beat. The rows without a refused beat cover the beats that correct framing
brings next, so a start between symbols can be refused for one cycle when
an enable is set that does not apply to it.

Late start
^^^^^^^^^^

A start inside an open data symbol (a data framing error) in its first cycle
at the port is accepted on a readiness that was decided for the next tone of
that symbol. The a priori side records in every cycle whether the readiness
for the next cycle was decided for a start, and a start accepted on the
readiness of a tone never takes a head, even one that it could take, so its
outcome does not depend on the fill of the slice. It is the only kind of
start that is accepted without its a priori beat. A start refused in its
first cycle is a waiting start from then on, and the readiness is decided
for it.

Such a start is accepted with zero bytes, raises the a priori framing error
(once, also when it found an open symbol) and leaves its beat owed. While a
beat is owed the a priori side handles the heads as it would for a waiting
start, hunting if the hunt is set, and discards the beat that start would
have joined. The later tones of the symbol wait for that: no tone above 0
takes a head while a beat is owed, and the readiness for the next tone
stays low until the cycle after the owed head has left. Unless that head
is an error case, only tone 0 loses its bytes. The next data start that is presented cancels an owed beat.

Slots and the a priori buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every tone accepted at the data port takes a slot, the count of accepted
tones modulo 512 (reset to 0). Beats dropped by data framing take none. The
tone job carries its bytes (zero when not joined), its slot, and the active
gain_A, which is sampled one cycle after acceptance like the LLR gain. One
cycle after acceptance stage 1 writes the bytes into the a priori buffer at
the slot, for every accepted tone.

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

The testbench ``dv/tb/ingress_apriori`` drives the slice alone behind a
registered data readiness, with random gaps on both ports and a stand-in of
the register rules that gives the next register values. Enables are switched
by commits at PPDU starts, and in a directed part the COMMIT write completes
while the PPDU start waits at the data port, or in the cycle before it is
presented, with the a priori beat early or late, switching the enable on and
off. Data symbols are cut short by TLAST or end without TLAST, so that the
next start comes inside the symbol. The a priori symbols are correct, short,
long, cut short without TLAST, without TLAST or without a start bit, and
once an unfinished symbol is followed by an a priori symbol of one beat. A
reference of the framing rules names, for every accepted tone, the a priori
beat it joins or zero, and the error count. It resets the slice once between
two data beats while a priori beats wait, and once more before a first a
priori symbol without its start bit, which must cost exactly one event. Beside it, the RAM wrapper alone at 512 x 384,
512 x 64 and 300 x 100 takes random reads and writes of different words in
one cycle against a shadow copy, with the next address already applied when
a read result is checked, and checks that the output is not held through a
cycle without a read.
