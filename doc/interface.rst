Interface
=========

Hoyos-SD has one clock ``i_clk`` and one synchronous active-low reset
``i_rst_n``. Every port below is sampled on the rising edge of ``i_clk``.
Channel estimates, data samples and a priori LLRs arrive on three
AXI4-Stream slave ports, LLRs leave on one AXI4-Stream master port, and the
host reaches the registers and RU tables through an APB4 slave.

Two builds ship from the same RTL. The 4-chain build has four receive
chains and the 8-chain build eight, selected at build time with the define
``HSD_RX8_BUILD`` (file list ``rtl/hsd_rx8.f``). Both carry up to four
streams, and they differ at the ports only in the widths of the channel and
data TDATA. Software tells them apart by the CHAINS field of the LATENCY
register.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - description
   * - ``i_clk``
     - 1
     - in
     - clock, 533 MHz
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_ch_tvalid``, ``o_ch_tready``
     - 1
     - in, out
     - channel-estimate handshake
   * - ``i_ch_tdata``
     - 400 (4 chains), 784 (8 chains), 112 (reduced build)
     - in
     - ``4 N_RX`` coefficients (``2 N_RX`` in the reduced build) and the
       noise-variance code
   * - ``i_ch_tuser``
     - 1
     - in
     - first beat of a channel set
   * - ``i_ch_tlast``
     - 1
     - in
     - last beat of a channel set
   * - ``i_data_tvalid``, ``o_data_tready``
     - 1
     - in, out
     - data handshake
   * - ``i_data_tdata``
     - 96 (4 chains), 192 (8 chains), 48 (reduced build)
     - in
     - ``N_RX`` complex samples
   * - ``i_data_tuser``
     - 56
     - in
     - tone and symbol flags, phase and slope, symbol and PPDU numbers
   * - ``i_data_tlast``
     - 1
     - in
     - tone 4,095 of a symbol
   * - ``i_ap_tvalid``, ``o_ap_tready``
     - 1
     - in, out
     - a priori handshake
   * - ``i_ap_tdata``
     - 384 (64 in the reduced build)
     - in
     - four lanes of 12 a priori LLRs (two lanes of 4 in the reduced build)
   * - ``i_ap_tkeep``
     - 48 (8 in the reduced build)
     - in
     - one bit per a priori byte
   * - ``i_ap_tuser``
     - 32 (28 in the reduced build)
     - in
     - tag of the data beat that the a priori beat belongs to
   * - ``i_ap_tlast``
     - 1
     - in
     - last beat of a PPDU's a priori stream
   * - ``o_llr_tvalid``, ``i_llr_tready``
     - 1
     - out, in
     - LLR handshake
   * - ``o_llr_tdata``
     - 384 (64 in the reduced build)
     - out
     - four lanes of 12 LLRs (two lanes of 4 in the reduced build)
   * - ``o_llr_tkeep``
     - 48 (8 in the reduced build)
     - out
     - one bit per LLR byte
   * - ``o_llr_tuser``
     - 74 (52 in the reduced build)
     - out
     - tone tag
   * - ``o_llr_tlast``
     - 1
     - out
     - tone 4,095 of a symbol
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1
     - in
     - APB4 control
   * - ``i_paddr``
     - 12
     - in
     - byte address, bits 1:0 ignored
   * - ``i_pwdata``, ``o_prdata``
     - 32
     - in, out
     - APB4 data
   * - ``i_pstrb``
     - 4
     - in
     - byte strobes
   * - ``i_pprot``
     - 3
     - in
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - 1
     - out
     - APB4 response
   * - ``o_irq``
     - 1
     - out
     - level-sensitive interrupt request

Channel-estimate port
^^^^^^^^^^^^^^^^^^^^^

One beat carries one tone. Coefficient ``H[r][c]`` (receive chain ``r``,
stream ``c``) has its real part in the low 12 bits and its imaginary part in
the high 12 bits, both two's complement. The noise-variance code lies above
the coefficients.

.. list-table::
   :header-rows: 1

   * - field
     - 4-chain build
     - 8-chain build
     - reduced build
   * - ``H[r][c]``
     - bits ``24*(4r + c) + 23 : 24*(4r + c)``, ``r`` and ``c`` from 0 to 3
     - bits ``24*(4r + c) + 23 : 24*(4r + c)``, ``r`` from 0 to 7, ``c``
       from 0 to 3
     - bits ``24*(2r + c) + 23 : 24*(2r + c)``, ``r`` and ``c`` from 0 to 1
   * - noise-variance code
     - bits 399:384
     - bits 783:768
     - bits 111:96

A channel set is 4,096 beats in tone order. ``i_ch_tuser`` is set on its
first beat and ``i_ch_tlast`` on its 4,096th.

Data port
^^^^^^^^^

Sample ``r`` occupies bits ``24r + 23 : 24r``, real part low, for ``r``
from 0 to 3 on the 4-chain build, from 0 to 7 on the 8-chain build and from
0 to 1 on the reduced build. A symbol is 4,096 beats in ascending tone
order, tone 0 first. The TUSER fields are:

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 0
     - skip
     - pilot or null tone, no LLRs
   * - 1
     - start
     - first tone of a symbol
   * - 2
     - mark
     - boundary symbol, channel bank swap (with start only)
   * - 3
     - ppdu
     - first symbol of a PPDU, applies a commit (with start and mark only)
   * - 19:4
     - phase
     - common phase, unsigned, 2^-16 turn (with start only)
   * - 35:20
     - slope
     - phase slope, signed, 2^-24 turn per tone (with start only)
   * - 51:36
     - symbol number
     - symbol number in the PPDU, 0 for the PPDU-start symbol (tag of the
       a priori pairing)
   * - 55:52
     - PPDU number
     - the sender's PPDU count, modulo 16 (tag of the a priori pairing)

Mark, ppdu, phase and slope are read only on a beat with start set. A PPDU
start is a beat with start, mark and ppdu all set. A beat with ppdu set and
mark clear is an ordinary symbol start.

LLR port
^^^^^^^^

One beat leaves for every data beat that belongs to a symbol, skipped tones
included. LLR ``j`` of lane ``t`` is byte ``12t + j`` of ``o_llr_tdata``,
and TKEEP bit ``12t + j`` marks it valid. Lane ``t`` carries original stream
``t``. The reduced layout build has two lanes of four LLRs, so there LLR
``j`` of lane ``t`` is byte ``4t + j``. The LLR values and the TKEEP rules
are given in the *Numerics* chapter, section *LLRs*.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - reduced build
     - name
     - meaning
   * - 11:0
     - 7:0
     - tone
     - tone index in the symbol
   * - 27:12
     - 23:8
     - symbol
     - symbols since the last PPDU start or reset (0 for the PPDU-start
       symbol and for the first symbol after reset), wraps
   * - 59:28
     - 39:24
     - user
     - user ID of lane ``t`` in bits ``28 + 8t + 7 : 28 + 8t`` (``24 + 8t +
       7 : 24 + 8t`` in the reduced build). Every lane carries the user ID of
       stream ``t`` of the tone's RU entry, whether the lane is valid or not.
   * - 63:60
     - 41:40
     - lane valid
     - lane ``t`` carries LLRs of an active stream
   * - 71:64
     - 49:42
     - RU index
     - RU table entry of the tone
   * - 72
     - 50
     - ppdu
     - tone 0 of a PPDU-start symbol
   * - 73
     - 51
     - no channel
     - the tone had no channel (see *Channel banks*)

``o_llr_tlast`` is set on tone 4,095 and on the last tone of a symbol cut
short by TLAST before tone 4,095. A symbol cut short by a new start beat has
no TLAST beat, and for the deadline check it ends when the next symbol's
first LLR beat is accepted.

With a priori information in use, the LLR port carries extrinsic LLRs, the
a posteriori LLR minus the a priori one, formed in metric units before the
scaling and saturation (see the *Numerics* chapter, section *LLRs*). The
host obtains the a posteriori value by adding the a priori LLR to the
output. Without a priori information in use (AP_ENABLE clear, or every
byte of the joined a priori beats 0), every LLR equals that of release 1.1,
except where release 1.1 saturated a path distance at 2^40 - 1. The path
metric is now 50 bits wide, so such a tone gives the unsaturated value.

A priori port
^^^^^^^^^^^^^

The a priori port has the layout of the LLR port. Byte ``12t + j`` of
``i_ap_tdata`` is the a priori LLR of bit ``j`` of original stream ``t``,
signed, with the sign convention and scale of the LLR port (a positive
value favours 0). A byte whose ``i_ap_tkeep`` bit is low is read as 0, and
the value -128 is read as -127, so the magnitudes used are at most 127.
Bytes of bits that the tone does not carry are ignored.

Every a priori beat carries in ``i_ap_tuser`` the tag of the data beat it
belongs to. ``i_ap_tlast`` is set exactly once in a PPDU's a priori stream,
on its last beat. This differs from the LLR port, whose TLAST marks the last
tone of every symbol. A source that sets TLAST at the end of every symbol or
of every transfer breaks the rule given in *A priori pairing*, and the
outcome then depends on when its beats arrive.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - name
     - meaning
   * - 11:0
     - tone
     - tone index in the symbol
   * - 27:12
     - symbol
     - symbol number, as on the data port
   * - 31:28
     - PPDU
     - PPDU number, as on the data port

The reduced layout build has an 8-bit tone field, so its symbol field lies
in bits 23:8 and its PPDU field in bits 27:24 (28 bits in all). Its data
has two lanes of four bytes (64 bits, 8 TKEEP bits), and byte ``4t + j`` is
bit ``j`` of stream ``t``. The a priori stream of a PPDU has one beat for
every data beat of its symbols, skipped tones included, in ascending order
of symbol and tone. How a data beat finds its a priori beat is given in *A
priori pairing*.

The port takes beats whether or not AP_ENABLE is set. While it is clear in
the active configuration, every tone is detected as in release 1.1, and the
beats taken are dropped or held as *A priori pairing* gives.

Timing at the ports
-------------------

An output stall is a cycle in which ``o_llr_tvalid`` is high and
``i_llr_tready`` is low. A receiver that holds ``i_llr_tready`` low while
``o_llr_tvalid`` is low causes no stall. Neither the data port nor the a
priori port accepts a beat in the cycle after an output stall.

Every tone has an input cycle ``x``. It is the later of the cycle in which
its data beat is accepted and the cycle in which the a priori beat that
decides it is accepted (the beat it is joined with, or the beat that gives
it zero bytes, see *A priori pairing*). For a tone that needs no a priori
beat, ``x`` is the cycle of its data beat. There are two exceptions:

* for a tone whose wait ends in a time-out, ``x`` is the cycle of the
  time-out,
* for a PPDU-start tone whose need for an a priori beat is changed by a
  COMMIT write that completes while it waits at the data head (see *A
  priori port*), ``x`` is the later of the cycle in which the write
  completes and the cycle of the a priori beat that then decides it.

The tone leaves the data slice in the first cycle after ``x`` that does not
follow an output stall (see *Data port*), and its LLR beat is presented in
cycle ``x + L + S``. ``L`` is the latency register value and ``S`` is the
number of output stall cycles from ``x`` on. This holds for every tone,
because a data beat is accepted only in a cycle in which the tone ahead of
it leaves, and no beat is accepted at either slave port in a cycle that
follows a stall.

``o_ch_tready``, ``o_data_tready``, ``o_ap_tready`` and ``o_llr_tvalid`` are
registers ANDed with ``i_rst_n``. Their value in cycle ``c + 1`` is decided
in cycle ``c``, so no input port other than ``i_rst_n`` reaches an
AXI4-Stream output in the same cycle. The gate with ``i_rst_n`` keeps the slave ports from accepting
a transfer, and the LLR port from presenting one, while the logic behind
them is in reset. It is the only combinational path from an input port to
an AXI4-Stream output, and the timing constraints give ``i_rst_n`` the same
input budget as the data ports. ``o_llr_tlast`` is low whenever
``o_llr_tvalid`` is low, reset included. ``o_llr_tdata``, ``o_llr_tkeep``
and ``o_llr_tuser`` then hold the last beat, or no defined value before the
first beat after reset.

Channel port
^^^^^^^^^^^^

Accepted channel beats enter a register slice of two entries. The beat in
the first entry is the head, and every channel event of a beat takes place
while it is the head.

* A beat accepted in cycle ``a`` is the head from cycle ``a + 1`` if the slice
  was empty, or from the cycle after the beat before it leaves.
* The head leaves in the first cycle in which it is the head, unless it is
  the first beat of a set and its claim is held. A held first beat stays at
  the head and leaves in the first cycle without a hold.
* ``o_ch_tready`` is high in cycle ``c + 1`` exactly when fewer than two beats
  are in the slice at the end of cycle ``c``. A port that sends at one beat
  per cycle without holds is therefore never refused.

The claim of a first beat at the head is held in cycle ``c`` when any of
these holds:

* a data beat accepted in ``c`` swaps the banks,
* a data beat was presented and refused in ``c - 1`` while the data readiness
  that applied in ``c - 1`` (below, decided in ``c - 2``) was false, whatever
  the stall, backlog and slice terms were,
* a start beat with mark set is presented and refused in ``c``, whatever the
  reason.

The events of a channel beat fall in these cycles:

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - framing error of the beat (first beat inside a set, wrong length)
     - its first cycle at the head, once per beat
   * - discard of a set cut short by a first beat
     - the first beat's first cycle at the head
   * - claim, and the beat sent to the QR
     - the cycle the beat leaves the head
   * - discard of a set ended by a wrong TLAST (a one-beat set included) or
       by a 4,096th beat without TLAST
     - the cycle that beat leaves the head
   * - channel set done (TLAST on the 4,096th beat)
     - the cycle the 4,096th beat leaves the head

A first beat that cuts a set short discards that set's bank, except when the
beat claims the same bank in that same cycle. The claim then replaces the set
and the bank stays writing. The framing error is raised in either case.

Every beat that leaves the head inside a set enters the QR one cycle later
and its record leaves the QR ``D`` cycles after that (``D`` is 122 on the
4-chain build, 134 on the 8-chain build and 58 on the reduced build, see
*QR arithmetic*, *Ports and timing*). The QR depth of the channel path is
therefore the slice, one input register and ``D``.

Data port
^^^^^^^^^

Accepted data beats that belong to a symbol enter a data slice of one
entry, the data head. A beat outside any symbol is dropped at the port and
does not enter it.

* A beat accepted in cycle ``a`` is the data head from cycle ``a + 1``.
* The head leaves in a cycle ``c`` that does not follow an output stall and
  in which it needs no a priori beat or the a priori slice decides it (see
  *A priori pairing*). The decision takes the head and the a priori slice as
  they are at the start of ``c``, so a head is decided in the first cycle in
  which the a priori beat that decides it is in the a priori slice.
* ``o_data_tready`` is high in cycle ``c + 1`` exactly when ``i_rst_n`` is high
  in ``c + 1`` and all of these hold in cycle ``c``:

  * ``c`` is not an output stall,
  * fewer than two completed record pairs wait to be written into the channel
    store at the end of ``c`` (possible only after data framing errors, which
    can make reads of one bank more frequent than every other cycle),
  * the data readiness is true,
  * the head term is true: the tone that is the data head in ``c + 1`` is
    decided in ``c + 1``, or there is none. That tone is the head of ``c``
    when it does not leave in ``c``, or else the tone accepted in ``c``. The
    term takes the a priori slice, the enables, the pending commit, the
    flushing state and the current PPDU as they are at the start of
    ``c + 1``.

A beat is therefore accepted only in a cycle in which the head, if there is
one, leaves, and the slice never holds more than one tone. The head term is
decided ahead only for a tone that is already known, the head or the beat
accepted at the port, so no readiness is ever predicted for a tag that has
not been presented. With the a priori stream ahead of the data or level
with it, every beat is accepted in its first cycle, start beats included,
and consecutive symbols take 4,096 cycles. A late a priori stream holds the
data port as a slow data source would.

The work on a data beat is split between the cycle in which it is accepted
and the cycle in which it leaves the slice. Everything that decides whether
the beat must wait for its channel is done at the port, because a tone that
waited for a pair after it left the slice would lose its latency. The
results travel with the beat.

.. list-table::
   :header-rows: 1

   * - cycle
     - what happens
   * - accepted at the port
     - symbol framing (tone count, start, TLAST, data framing errors), the
       bank choice, the swap of a marked start, the decision whether the
       tone has channel (see *Channel banks*), and the tag of the tone (see
       *A priori pairing*)
   * - leaves the data slice
     - the join with the a priori beat or zero bytes, the enable, AP_GAIN,
       gain and clip that apply, a commit applied by a PPDU start, the
       current PPDU and the symbol fields of the pairing, the cut-in and
       flush rules, the RU walk, the a priori buffer slot, the channel-store
       read (two cycles later), and every event of the beat (symbol start,
       PPDU start, swap, data framing error, missing channel, a priori
       framing error)

Because commits, register values and events all take effect when a tone
leaves, and tones leave in order, a commit applied by a PPDU start never
reaches a tone of the previous PPDU, and a tone of the new PPDU never takes
the values of the old one. A marked start is accepted only in a cycle in
which the tone ahead of it leaves, so the data head always reads the
active bank.

While the backlog term is high no beat is accepted, but the data head and
the two tones in the stages behind it still read the channel store. The
pair buffer holds two pairs when the term rises, takes at most one pair
every other cycle and writes one in every cycle without a read of the same
bank, so it holds at most three of its four pairs.

The data readiness is decided from the state after the events of cycle
``c``: the active bank, the bank states, the written pairs, and the symbol
position after any beat accepted in ``c``. Let ``A`` be the active bank, ``B``
the other bank and ``n`` the next tone of an open symbol. A bank without a set
(invalid) never delays a beat, so "pair ``p`` of a bank is ready" below means
that the bank is invalid or that pair ``p`` is readable.

.. list-table::
   :header-rows: 1

   * - in cycle ``c``
     - the data readiness is true when
   * - a beat without start is presented and refused
     - no symbol is open, ``n`` is odd, or pair ``n / 2`` of ``A`` is ready
   * - a beat with start and mark is presented and refused, and ``B`` holds
       a set
     - pair 0 of ``B`` is readable
   * - another beat with start is presented and refused
     - pair 0 of ``A`` is ready
   * - no beat is refused and a symbol is open
     - ``n`` is odd, or pair ``n / 2`` of ``A`` is ready
   * - no beat is refused and no symbol is open
     - pair 0 of ``A`` is ready and pair 0 of ``B`` is ready

A refused beat must stay unchanged, so from its second cycle of waiting the
decision is exact for that beat. Only the first cycle of a beat uses the
rows without a refused beat, which cover any beat that may come. An unmarked
start, or a beat outside a symbol, can therefore be refused for one cycle
between symbols while the other bank waits for its pair 0.

Pair ``p`` of a bank is readable in the decision of cycle ``c`` when the bank
holds a set that was not claimed in ``c`` and whose pair ``p`` was written
into the bank before ``c``. The odd record of the pair leaves the QR in cycle
``q``, and the pair is written in cycle ``q + 1``, or up to two cycles later
while detection reads the same bank. Pair ``p`` is therefore readable in the
decision of a cycle from ``q + 2`` to ``q + 4``, later only while two or more
pairs wait, and ``o_data_tready`` rises between ``q + 3`` and ``q + 5``.

A data beat presented from cycle ``P`` is accepted no later than cycle
``max(P, R) + W + X``, where

* ``R`` is the cycle in which the channel port accepted the beat that the data
  beat waits for: the odd beat ``2p + 1`` of the set whose pair ``p`` it needs,
  or the first beat or early TLAST beat that ends that set short,
* ``X`` is the number of cycles of the wait with an output stall in the cycle
  before, with two or more pairs waiting to be written, or with the head
  term false,
* ``W = D + 9``.

.. list-table::
   :header-rows: 1

   * - term of ``W``
     - cycles
   * - register slice, the beat behind one other beat
     - 2
   * - QR input register
     - 1
   * - QR
     - ``D``
   * - pair buffer
     - 1
   * - bank port taken by reads of tones accepted before the wait (the data
       head and two tones behind it)
     - 3
   * - written count register
     - 1
   * - data readiness register
     - 1

A waiting data beat holds every claim at the channel head, so the set it
waits for keeps its bank until the pair is written or the set is cut short.
A set cut short is discarded when the cutting beat is the head, and a beat
waiting on it is accepted one cycle later as a tone without channel. With
``D`` of 122, 134 and 58, ``W`` is 131, 143 and 67 cycles. The channel store
testbench measured at most ``D + 4`` at QR depths of 41 and 301 cycles. A channel source that
pauses inside a set delays only the data beats that need records of that
set, which is an upstream stall and not a fault.

A priori port
^^^^^^^^^^^^^

Accepted a priori beats enter an a priori slice of two entries, and the
beat in the first entry is the head.

* A beat accepted in cycle ``a`` is the head from cycle ``a + 1`` if the slice
  was empty, or from the cycle after the beats before it leave.
* A beat leaves when it is joined with the data head that leaves in that
  cycle, or when it is dropped (see *A priori pairing*). Both entries can
  leave in one cycle, when the first is dropped and the second is dropped
  or joined. The port takes at most one beat a cycle, so a stream of
  surplus beats drains at one beat a cycle.
* ``o_ap_tready`` is high in cycle ``c + 1`` exactly when ``i_rst_n`` is high
  in ``c + 1``, fewer than two beats are in the slice at the end of cycle
  ``c``, and ``c`` is not an output stall. The enables play no part in it.
* While the port is flushing (see *Flushing and arming*), accepted beats are
  discarded and never enter the slice.

The stall term keeps the a priori port from taking a beat in the cycle
after a stall, in which no data head can leave. Without it, a tone whose a
priori beat arrived in that cycle could queue behind a tone that the stall
delayed, and its latency would no longer follow from its input cycle.

While AP_ENABLE is clear and the port is not flushing, beats still enter
the slice. Heads of a PPDU earlier than the current PPDU are dropped, as in
every cycle, so the rest of a stream that ran past its data drains once
the next PPDU has started. A head of the current or
a later PPDU stays, so the slice fills and the port then waits until the
enable is set again.

A tone at the head of the data slice needs an a priori beat in cycle ``c``
when the enable that applies to it in ``c`` is set (see *Joining the two
streams*), and it is not a tone that *A priori pairing*, *Wait limit* or
*Flushing and arming* gives zero bytes without looking at the slice. The
enables, the pending commit and the flushing state are taken as they are in
``c``. A COMMIT write that completes in cycle ``c`` therefore applies to a
PPDU-start tone that leaves after ``c``. A PPDU-start beat is accepted only
in a cycle in which the tone ahead of it leaves, and it leaves itself in
the next cycle unless it waits for its own a priori beat or a stall. A
COMMIT write that completes while the beat waits at the data port, or in
its accepting cycle, therefore applies to it, and one that completes later
applies only while the tone still waits at the head. A sender that writes
COMMIT while a PPDU-start beat may be waiting at the data port or at the
data head must expect either outcome.

Symbol framing
--------------

The ingress counts tones from a beat with start set. A symbol ends at the beat
with ``i_data_tlast`` set, which must be tone 4,095.

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - start on a beat inside a symbol
     - framing error, the old symbol ends without a TLAST beat at the output,
       the beat starts a new symbol as tone 0
   * - TLAST before tone 4,095
     - framing error, the beat is emitted with TLAST and the symbol ends
   * - no TLAST on tone 4,095
     - framing error, the symbol ends after tone 4,095 (emitted with TLAST)
   * - beat outside a symbol
     - dropped, no LLR beat, no error

A channel set with TLAST before its 4,096th beat, a new first beat before its
4,096th beat, or no TLAST on its 4,096th beat is discarded. Its bank becomes
invalid and the framing-error flag is set. When the new first beat claims the
same bank in the cycle it cuts the set short, the new set takes the bank
instead and the bank stays writing. Beats after a complete or a discarded
set, or after reset, are dropped without a framing error until the next first
beat.

Joining the two streams
-----------------------

The enable that applies to a tone is AP_ENABLE of the active configuration
in the cycle in which the tone leaves the data slice. A PPDU-start tone that
applies a pending commit is the exception: the AP_ENABLE of the shadow
register applies to it, which is the value that becomes active with that
tone. Each tone captures the active AP_GAIN when it leaves the slice, and a
PPDU-start tone that applies a commit captures the new value.

A tone that needs an a priori beat leaves the data slice only in a cycle in
which the a priori slice decides it. When an entry carries the tone's own
tag, the two are joined and the entry leaves the a priori slice in that
cycle, so a late a priori stream holds the tone as a slow data source would.
A joined tone's bytes are used as they are, with TKEEP applied. Every other
tone carries zero a priori information: a tone whose enable is clear, and a
tone that *A priori pairing* gives zero bytes. Beats dropped by the data
framing (outside any symbol) take no a priori beat.

A priori pairing
----------------

Every data beat that belongs to a symbol has a tag of the same three fields
as an a priori beat: the PPDU and symbol fields of its symbol's start beat
and its own tone index. The tag is formed when the beat is accepted and
travels with it in the data slice. It is joined with the a priori beat that carries the
same tag. A sender that uses the a priori port drives both fields on every
data beat (not only on start beats), with the same values on every beat of
a symbol. The outcome of every case below depends only on the order of the
beats at the data port and at the a priori port, never on when the a priori
beats arrive.

The PPDU field counts the PPDU starts presented at the data port, modulo
16. Every PPDU start, a replay included, carries the field 1 above that of
the PPDU start before it, whatever PPDU it replays. The symbol field counts
the symbols of a PPDU from 0 at its start beat, also for a replay that
carries only some of the symbols of the original PPDU.

Tags are ordered by PPDU field, then symbol, then tone. The PPDU field of
an a priori beat is compared with that of the data side modulo 16: when it
lies 1 to 7 above, the beat is later, and when it lies 8 to 15 above, the
beat is earlier. The current PPDU is the PPDU field of the last start tone
that left the data slice, whatever its enable, and 0 after reset. A sender
keeps the a priori stream within seven PPDUs above the current PPDU. It
therefore numbers the first PPDU after a reset from 0 to 7 (it normally
restarts its count at 0), or its a priori beats that arrive before that
PPDU's start beat count as earlier and are dropped.

In every cycle ``c`` the a priori slice compares both of its entries, as
they are at the start of ``c``, with the current PPDU and with the tag ``D``
of the data head. The entries are taken in order, the first entry first,
and the first of these rows that applies to an entry gives its outcome:

.. list-table::
   :header-rows: 1

   * - entry
     - outcome
   * - of a PPDU earlier than the current PPDU, also with tag ``D``
     - dropped, the next entry is taken
   * - below ``D``, while the data head needs an a priori beat
     - dropped, the next entry is taken
   * - equal to ``D``, while the data head needs an a priori beat
     - the head is decided and joined, and the entry leaves with it
   * - otherwise
     - the entry stays, and so does the entry behind it

A data head that needs an a priori beat is decided with zero bytes when the
entry that stays is above ``D``. When no entry stays, it is decided with
zero bytes if the last beat to leave the slice, counting the beats dropped
in ``c``, had TLAST, belongs to the PPDU of ``D`` and lies below ``D``.
Otherwise it is not decided in ``c``. A dropped beat raises no event. Heads
of the current or a later PPDU are dropped only while a data head needs an
a priori beat, so beats that the data side has passed may wait in the slice
until the next tone that needs one.

A data head that is decided but follows an output stall stays, and so does
the entry it would be joined with. The entries dropped in that cycle still
leave.

Every a priori beat that a tone can use is therefore either in the slice
when the tone becomes the head, or arrives later, and the beats ahead of it
in the slice are dropped in the cycle in which it becomes the first entry
that stays. The cases work out as below, for a data head ``D`` that needs an
a priori beat, with the entries at the start of the cycle:

.. list-table::
   :header-rows: 1

   * - entries
     - outcome in the cycle
   * - own beat
     - joined
   * - stale beat, own beat
     - stale beat dropped, own beat joined
   * - two stale beats
     - both dropped, not decided, the port takes a beat again from the
       next cycle
   * - stale beat, beat above ``D``
     - stale beat dropped, zero bytes
   * - beat above ``D``
     - zero bytes, the beat stays
   * - empty, last beat out had TLAST and lies below ``D`` in its PPDU
     - zero bytes
   * - stale beat with TLAST of the PPDU of ``D``
     - dropped, zero bytes
   * - empty otherwise
     - not decided

The decision depends only on the first beat of the a priori stream, after
the beats that earlier tones dropped or joined, that is not below ``D``, so
it follows from the order of the two streams alone. A tone is decided no
later than the first cycle after the later of its two input beats in which
it is the head, and in the normal case it becomes the head in that cycle
(see *Timing at the ports*).

A start beat inside an open symbol (a data framing error) opens a cut-in
symbol. Its first tone takes zero bytes without looking at the slice. When
it leaves the data slice, its PPDU and symbol fields are compared with
those of the symbol it cuts, the PPDU field modulo 16 as above. When they are above (a PPDU field 1 to 7 above, or an equal
PPDU field and a higher symbol field), the later tones of the cut-in symbol
are joined by their tags like those of any other symbol. Otherwise every
tone of the cut-in symbol takes zero bytes without looking at the slice.
Equal fields come from a start bit set by mistake. Lower fields are treated
alike because the a priori beats of the cut-in symbol come before those of
the cut symbol in the stream, so the tones of the cut symbol may already
have dropped them as below.

A data symbol whose enable is set raises at most one a priori framing error
event, which sets IRQ_STATUS bit 5 and increments counter 9. It is raised in
the cycle in which the first tone of the symbol with zero bytes leaves the
data slice.

The cases of misframed streams come out as below. In each, the symbols
that follow are joined with their own a priori beats.

.. list-table::
   :header-rows: 1

   * - case
     - effect
   * - a priori beats missing (a lost beat, a short symbol, missing
       symbols)
     - the data beats of the missing tags use zero bytes, one event for
       every symbol that has such beats
   * - a priori stream of a PPDU shorter than its data, with TLAST on its
       last beat
     - the remaining data beats of the PPDU use zero bytes, one event a
       symbol
   * - extra a priori beats, repeated or out of order, or beats of tones
       that the data side has passed
     - dropped when a data head above them needs an a priori beat, no
       event
   * - a priori stream of a PPDU longer than its data
     - the rest is dropped, one beat a cycle, from the cycle after the next
       PPDU's first start tone leaves the data slice, whatever the enable,
       or earlier as beats below that start while it waits at the head
   * - data symbol without its start bit
     - its beats are dropped by the data framing, and its a priori beats are
       dropped when the next symbol's first tone is the data head
   * - start beat inside a data symbol with fields not above those of the
       symbol it cuts (a start bit set by mistake, or a lower symbol)
     - the cut-in symbol uses zero bytes (one event), and the remaining a
       priori beats of both symbols are dropped at the next symbol
   * - data symbol cut short by a start beat of a later symbol
     - the cut symbol's remaining a priori beats are dropped, and the new
       symbol uses zero bytes on tone 0 (one event) and is joined from tone 1
   * - data symbol ended early by TLAST
     - its tones are joined, and the rest of its a priori symbol is dropped
       at the next symbol
   * - no TLAST on tone 4,095 of a data symbol
     - none, the symbol ends after tone 4,095
   * - a priori stream that stops without TLAST, no a priori beat for a
       PPDU, a replay tagged with its original PPDU field, or any other
       stream that leaves a data beat waiting on an empty slice
     - with AP_WAIT set, a time-out after the wait limit, then zero bytes
       to the end of the PPDU and of every later PPDU whose start leaves
       the data slice before the port is armed again, one event a symbol.
       With AP_WAIT 0 the data head waits for good and the data port stops.
       A marked start that then waits at the data port holds every claim,
       so the channel port stops too once its slice is full

A sender sends no beat of a PPDU after that PPDU's TLAST beat, because a
tone that the empty slice has already decided would not see it. A short a
priori stream without TLAST on its last beat leaves the next tone of that
PPDU waiting at the data head until an a priori beat of a higher tag
arrives, as a late stream would, or until the wait limit ends the wait.

Every PPDU whose enable is set must have an a priori stream of at least one
beat. Its first start tone waits at the data head until the slice decides
it, so a PPDU without a priori beats holds the data port until a beat of a
later PPDU arrives or the wait limit ends the wait. The smallest stream is one beat with the tag of tone 0
of symbol 0, TKEEP all low and TLAST set. Tone 0 is joined with it, every
other tone of the PPDU takes zero bytes from the empty slice, and every
symbol raises one event (symbol 0 on tone 1).

While AP_ENABLE is clear, heads of the current or a later PPDU stay in the
slice and heads of earlier PPDUs are dropped. A stream that runs past its
data, a stream sent for a PPDU whose enable is clear and the rest of an
aborted replay therefore drain once a later PPDU has started at the data
port, and they cannot meet the beats of a later PPDU that reuses their PPDU
field. A stream of a PPDU that no data start beat has reached waits, two
beats in the slice and the rest at the port. The window of seven PPDUs
therefore holds while the enable is clear too. A source that presents the
stream of an enabled PPDU while that PPDU lies more than seven above the
current PPDU loses the beats taken into the slice as earlier.

Reset clears AP_ENABLE and the current PPDU, and leaves the port flushing
(see *Flushing and arming*), so no beat of a stream cut by the reset enters
the slice before software arms the port.

Wait limit
^^^^^^^^^^

A tone that waits at the data head for an a priori beat waits as it would
for a slow data source. A sender that breaks the rules above may never send
the beat that decides it, so the ingress can bound the wait. AP_WAIT in APRIORI bits
11:8 sets the limit. AP_WAIT 0, the reset value, sets no limit. AP_WAIT
``n`` from 1 to 15 sets a limit of 2^(n + 9) cycles, from 1,024 (1.9 us)
to 16,777,216 (31 ms). With a limit set, the a priori beat that decides a
tone must be accepted no later than cycle ``h + limit - 2``, where ``h`` is
the tone's first cycle as the data head and nothing else holds the head. A
beat accepted in ``h + limit - 1`` is seen by the slice only from the next
cycle, so the head times out in ``h + limit - 1`` and the beat is
discarded.

The wait count is 0 after reset and after every cycle in which a tone
leaves the data slice. It increases by one at the end of any other cycle
``c`` in which the data head needs an a priori beat by the enables and
flags of ``c`` and the a priori slice does not decide it in ``c``. An empty
slice and entries that are dropped count alike. A cycle that follows an
output stall counts only when the head is not decided in it. The count
stops at 2^24, the largest limit. The AP_WAIT of the shadow register
applies while the data head is a PPDU start and a commit is pending, and
that of the active configuration otherwise.

A time-out happens at the end of a cycle ``c`` in which the count
increases to a value at or above the limit, so a limit lowered below the
count takes effect at the next cycle that counts. At a time-out

* the slice is emptied at the end of ``c``, a beat accepted at the a priori
  port in ``c`` included, and the emptied beats do not count as leaving it,
* the port is flushing from ``c + 1`` (see *Flushing and arming*),
* IRQ_STATUS bit 6 is set,
* the waiting head needs no a priori beat from ``c + 1`` on. It leaves in
  the first cycle from ``c + 1`` that does not follow an output stall, with
  zero bytes, also when the port has been armed again in between, and
  raises its symbol's a priori framing error event unless the symbol has
  raised it already.

A head that nothing else holds therefore leaves exactly limit cycles after
its first cycle as the head, as long as its enable does not change while
it waits.

Flushing and arming
^^^^^^^^^^^^^^^^^^^

Reset and a time-out set the port flushing, and STATUS bit 11 reads 1 while
it is. While the port is flushing, the slice is empty, so ``o_ap_tready``
is high in every cycle that does not follow an output stall, and every
accepted a priori beat is discarded. No data beat
needs an a priori beat. The current PPDU is flushed from a time-out, or from
its PPDU-start tone when that tone leaves the data slice while the port is
flushing, up to the first PPDU-start tone that leaves after the flush has
ended, other than a tone that timed out. Reset leaves no PPDU flushed, so
the stream of the first PPDU after the arming may run ahead of its start
beat. A tone whose enable is set takes zero bytes without looking at the
slice when it leaves the data slice while the port is flushing or the
current PPDU is flushed. Each symbol of a flushed PPDU
raises one a priori framing error event. A beat whose enable is clear
takes no a priori information and raises no event, as at any time. While
the current PPDU is flushed, heads of the slice whose PPDU field equals the
current PPDU are dropped like heads of an earlier PPDU.

Software arms the port by writing 1 to AP_ARM (CTRL bit 1). AP_ARM is taken
whether or not a commit is pending and whatever AP_ENABLE is. A CTRL write
that sets COMMIT while a commit is pending is refused whole, AP_ARM
included. When the write completes in cycle ``c``, the flush ends at the end
of the first cycle from ``c`` on in which no a priori beat is presented and
no time-out happens. Beats accepted up to that cycle are discarded, so
beats that were queued between the source and the port are drained before
the slice takes any. A source that presents beats in every cycle keeps the
port flushing, and STATUS bit 11 then stays 1. An AP_ARM write while the
port is not flushing has no effect. A data head takes the flushing state of
its own cycle.

After a reset, software sets APRIORI and the RU table for the next PPDU,
writes COMMIT, stops the a priori source and writes AP_ARM. It starts the
source once STATUS bit 11 reads 0. After a time-out, which it sees as
IRQ_STATUS bit 6, it stops the source, writes AP_ARM and starts the source
with the stream of the first PPDU whose start has not yet left the data
slice. The PPDU that timed out runs to its end with zero bytes, and so does
every later PPDU whose start leaves the data slice before the flush has
ended. Software
reads the symbol counter (counter 0) and the PPDU fields it has sent to
tell which PPDU that is.

Channel banks
-------------

Two banks hold channel records. Their states are given in the status
register.

.. list-table::
   :header-rows: 1

   * - code
     - state
     - meaning
   * - 0
     - invalid
     - nothing usable
   * - 1
     - writing
     - a set is being written, not yet used
   * - 2
     - ready
     - a complete set whose last record has been written, not yet used
   * - 3
     - active
     - serving detection
   * - 4
     - active writing
     - serving detection while its set is still written

The first beat of a channel set claims the bank that is not active and sets it
to writing when it leaves the channel head (see *Timing at the ports*). A
ready set in that bank is dropped. After reset bank 0 counts as the active
bank, so the first set claims bank 1. A start beat with mark set swaps banks
when the other bank is writing or ready, and the bank that was active becomes
invalid. Without such a set the active bank stays and the missing-channel
flag is set. Records of a set never serve a symbol whose swap happened before
that set claimed the bank.

A data beat takes its bank and its channel from the state at the start of its
accepting cycle, before that cycle's claim, discard and swap, except that a
marked start that swaps already uses the new bank. It reads the pair two
cycles after it leaves the data slice. A marked start is accepted only in a
cycle in which the tone ahead of it leaves, so the data head always reads
the active bank, and a tone accepted before a discard keeps its record.

Because a claim happens when the first beat leaves the head, a first beat accepted at the channel port
in cycle ``m - 1`` does not claim in time for a marked start accepted in cycle
``m``. The mark uses the banks as they were, and the claim follows in
``m + 1`` on the new non-active bank.

.. list-table::
   :header-rows: 1

   * - tone
     - detected with channel when
   * - a start (tone 0)
     - its bank holds a set and pair 0 of that bank is readable in the
       accepting cycle
   * - an even tone after the start
     - its bank holds a set
   * - an odd tone
     - its bank holds a set and the even tone before it had channel

Between symbols and in a wait the data readiness guarantees that pair 0 is
readable, so a start without channel in a bank that holds a set can only be a
start inside a symbol that is accepted in its first cycle. Its odd partner
then also has no channel, and the tones from tone 2 on wait for their pairs as
usual. A tone without channel, skipped and inactive tones included, is
emitted with zero LLRs and the no-channel bit, and raises one missing-channel
event. A marked start without a set to swap in raises one missing-channel
event, also when its tone has no channel.

RU table
--------

Two copies of 256 entries exist. The host writes the shadow copy through the
register window, and a commit makes it active at the next PPDU start. The
walk over the active copy restarts at entry 0 on every symbol and moves to
entry ``n + 1`` at the first tone ``t >= first_tone[n + 1]``, unless entry
``n`` has its last bit set or is entry 255. The walk moves at most one entry
per tone. Each tone uses the entry that is current after this step.

Every tone of a symbol walks the table that is active in the cycle after
the symbol's start tone leaves the data slice, which is the table applied by
that tone when it applies a commit. This holds for any spacing of start
beats, one beat apart included. A commit applied by a later start tone, and
host writes to the copy that then becomes the shadow, never change the entry
of a tone that left the data slice before it. For example, a one-beat PPDU-start symbol whose
entry 1 starts at tone 0 uses entry 1 even when the next beat is a PPDU
start that applies a commit.

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 11:0
     - first tone
     - first tone of the entry
   * - 12
     - active
     - tones of the entry carry LLRs
   * - 13
     - last
     - last entry of the table, it covers the remaining tones
   * - 15:14
     - streams
     - stream count minus one
   * - 47:16
     - user
     - user ID of stream ``t`` in bits ``16 + 8t + 7 : 16 + 8t``
   * - 59:48
     - constellation
     - code of stream ``t`` in bits ``48 + 3t + 2 : 48 + 3t``
   * - 63:60
     - reserved
     - write 0

Constellation codes are 0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM, 4 256-QAM,
5 1024-QAM, 6 4096-QAM and 7 reserved (read as 4096-QAM). A lane is valid
when its tone is not skipped, its entry is active and the lane number is
below the stream count.

The bit positions above hold at every build. The 4-chain and 8-chain builds
store every bit as written, code 7 included. A smaller build, such as the
reduced layout build (``N_TONE`` = 256, ``N_STREAM`` = 2, ``PAM_MAX`` = 4),
stores an entry as follows:

- First tone bits 11 down to ``log2(N_TONE)`` are ignored on write and read
  back as 0.
- The user and constellation fields of streams ``N_STREAM`` and up are
  ignored on write and read back as 0.
- A stream count above ``N_STREAM`` is stored as ``N_STREAM``.
- A constellation code above the largest that ``PAM_MAX`` allows (code 2,
  16-QAM, at ``PAM_MAX`` = 4) is stored as that largest code.

A read returns the stored entry, so a saturated field reads back saturated.

Registers
---------

All registers are 32 bits wide. Unlisted bits read 0 and ignore writes.
Writes honour PSTRB on registers, and writes to read-only registers are
ignored without PSLVERR. A register read returns the value held in the
cycle of the setup phase. A read or write of an unmapped address
gives PSLVERR and has no effect, and its read data is 0.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x48534401
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 COMMIT, write 1 to request a commit, reads 1 while it is
       pending, bit 1 AP_ARM, write 1 to end a flush of the a priori port,
       reads 0
   * - 0x008
     - STATUS
     - RO
     - 0x800
     - 2:0 bank 0 state, 6:4 bank 1 state, 8 active bank, 9 active RU copy,
       10 commit pending, 11 a priori port flushing
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - 0 framing error, 1 missing channel, 2 deadline miss, 3 timer
       overflow, 4 saturation, 5 a priori framing error, 6 a priori
       time-out
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per IRQ_STATUS bit
   * - 0x014
     - LATENCY
     - RO
     - see fields
     - 15:0 latency ``L`` in cycles, 17:16 CHAINS build code
   * - 0x020
     - GAIN
     - RW, shadowed
     - 0x0400
     - 15:0 LLR gain, unsigned Q8.8
   * - 0x024
     - CLIP
     - RW, shadowed
     - 0x7F
     - 6:0 clip magnitude
   * - 0x028
     - DEADLINE
     - RW, shadowed
     - 0
     - 15:0 cycles from the cycle in which a symbol's first tone leaves the
       data slice to its last LLR beat, 0 disables the check
   * - 0x02C
     - APRIORI
     - RW, shadowed
     - 0
     - 0 AP_ENABLE, 11:8 AP_WAIT, a priori wait limit of 2^(AP_WAIT + 9)
       cycles, 0 for none, 30:16 AP_GAIN, a priori gain, unsigned Q3.12
   * - 0x100 to 0x124
     - COUNT
     - RO
     - 0
     - counters of the current PPDU
   * - 0x140 to 0x164
     - LAST_COUNT
     - RO
     - 0
     - the same counters of the previous PPDU
   * - 0x800 to 0xFFC
     - RU_WINDOW
     - RW
     - none
     - shadow RU entry ``n`` bits 31:0 at ``0x800 + 8n``, bits 63:32 at
       ``0x804 + 8n``

``o_irq`` is high while any bit of IRQ_STATUS is set together with its
enable bit.

The latency ``L`` is 361 cycles on both the 4-chain and the 8-chain build,
with a priori information in use or not (see *Timing at the ports*).
CHAINS encodes the build as below. Release 1.0 parts read 0 in bits 31:16 of
LATENCY, so a driver that finds code 0 can take any part as a 4-chain build.

.. list-table::
   :header-rows: 1

   * - CHAINS
     - build
   * - 0
     - 4-chain build
   * - 1
     - 8-chain build
   * - 2
     - reduced layout build (2 chains, 2 streams)
   * - 3
     - not used

Counters
^^^^^^^^

The counters are 32 bits wide and saturate. Counter ``k`` is at
``0x100 + 4k`` and its last-PPDU copy at ``0x140 + 4k``.

.. list-table::
   :header-rows: 1

   * - k
     - counter
     - event point
   * - 0
     - symbols
     - a start tone leaving the data slice
   * - 1
     - output tones
     - an LLR beat accepted
   * - 2
     - channel sets
     - a set's 4,096th beat leaving the channel head without error
   * - 3
     - swaps
     - a bank swap
   * - 4
     - framing errors
     - a data or channel framing error, counted once for a beat of either
       port with more than one (such as a start beat inside a symbol that
       carries an early TLAST), and twice for a data and a channel error in
       the same cycle
   * - 5
     - missing channel
     - a mark without a set to swap in, or a tone without channel (see
       *Channel banks*), counted once for a beat that is both
   * - 6
     - deadline misses
     - a deadline passing
   * - 7
     - saturations
     - an LLR beat accepted of a tone with a saturated value, or a QR
       record with a saturated value
   * - 8
     - clips
     - an LLR beat accepted of a tone with at least one clipped LLR
   * - 9
     - a priori framing errors
     - an a priori framing error event (see *A priori pairing*)

Input-side counters (0, 2, 3, 4, 5 and 9) restart when the PPDU-start tone
leaves the data slice. The data events of counters 0, 3, 4, 5 and 9 are
counted when their tone leaves the data slice, so they count toward the
PPDU of their tone. Output-side counters (1, 6, 7 and 8) restart when the PPDU-start
tone's LLR beat is accepted. At a restart the counter is copied to its
last-PPDU register, and an event in the same cycle counts toward the new
PPDU, so the counter loads 1.

Shadowed registers and commits
------------------------------

GAIN, CLIP, DEADLINE and APRIORI are written into shadow copies. Writing 1 to COMMIT
sets commit pending. When the next PPDU-start tone leaves the data slice in
a later cycle than the one that completed the COMMIT write, the shadow
values become active and the RU copies exchange roles, and commit pending
clears in the same cycle. The copy that becomes the shadow holds the previous table, so
the host writes every entry it needs before each commit. A PPDU-start tone
that leaves the data slice in the same cycle as the COMMIT write does not
apply it. Midamble marks never apply a commit.

While a commit is pending, writes to the RU window, GAIN, CLIP, DEADLINE and
APRIORI are refused with PSLVERR and have no effect, and so is a write of 1 to
COMMIT. A second commit can therefore only be requested once CTRL reads 0.
Reads return the shadow values. Commit pending is still set in the cycle
that applies a commit, so a COMMIT write completing in that cycle is refused
and the next PPDU start keeps the table just applied. CTRL holds no other
field, so a CTRL write that does not set COMMIT (bit 0 or PSTRB bit 0 low)
has no effect on commits and completes without PSLVERR at any time. Its
AP_ARM bit acts as given in *Flushing and arming*.

Each tone captures the active gain, clip value and AP_GAIN when it leaves
the data slice, and each symbol captures the active deadline when its first
tone leaves. The
AP_ENABLE that applies to a beat is given in *Joining the two streams*.

AP_GAIN (``gain_A``, largest value 8 - 2^-12) multiplies the a priori
penalty, as given in the *Numerics* chapter.

APB timing
^^^^^^^^^^

Register accesses and RU window writes complete in the access phase with no
wait state. A read of the RU window takes one wait state. An event changes a
counter or flag at the end of its cycle, so a read whose setup phase comes
in a later cycle returns the new value. A write to the RU window with PSTRB other
than 0xF gives PSLVERR and has no effect.

Reset
-----

While ``i_rst_n`` is low, ``o_ch_tready``, ``o_data_tready``,
``o_ap_tready``, ``o_llr_tvalid``, ``o_pready`` and ``o_irq`` are low, every
register takes its reset value, both banks and both RU copies become
invalid, and every tone in flight is discarded. The channel slice and the
data slice empty and no claim is held. The TREADY registers of the channel and data ports
reset to 1, so a transfer on either port is accepted in the first cycle
after ``i_rst_n`` rises, and a data beat that waited before the reset is then
taken without channel. RAM contents are not reset. Both RU copies are
invalid after reset, and a copy becomes valid when a commit makes it active.
While the active copy is invalid, every tone is inactive and carries no
LLRs, and its RU index and user fields are 0. The RU walk then stays at
entry 0 and reads no entry, so no content of a copy that was never written
reaches a tone.

Reset empties the a priori slice, forgets the last beat that left it and
the current PPDU (taken as 0), clears the wait count and APRIORI in both its
shadow and its active copy, and sets the a priori port flushing. The TREADY
register of the a priori port resets to 1, so a beat presented in the first
cycle after ``i_rst_n`` rises is taken and discarded. The port stays
flushing until software arms it (see *Flushing and arming*). A data
beat that waited before the reset is taken without a priori information.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests in the same cycle
     - outcome
   * - a first beat at the channel head and a marked start beat that swaps
     - the swap happens and the claim is held for that cycle, the set claims
       the new non-active bank one cycle later (or when a hold ends), and
       ``o_ch_tready`` falls only if the slice fills
   * - a first beat at the channel head and a data beat refused for its pair
       in the cycle before
     - a set cut short by the first beat is discarded now, the claim waits
       until no beat is refused for its pair
   * - a first beat at the channel head and a marked start refused at the
       data port for any reason (stall, backlog, pair or head term)
     - the claim is held in that cycle, as for a beat refused for its pair
   * - a first beat at the head that cuts short a set in the bank it claims
     - the claim replaces the set, the bank stays writing, and the framing
       error is raised
   * - a marked start inside a symbol and a set in the other bank whose
       pair 0 is not written
     - the swap happens, and tones 0 and 1 are detected without channel,
       each with a missing-channel event
   * - a marked start beat and a ready or writing set in the other bank
     - the swap takes that set, a ready set in the active bank is not
       possible
   * - a COMMIT write and a PPDU-start tone leaving the data slice
     - the commit waits for the next PPDU start
   * - a PPDU-start tone that applies a pending commit which switches
       AP_ENABLE
     - the new AP_ENABLE applies to that tone already, so a tone switched
       on is joined with an a priori beat and one switched off takes none,
       and the tone captures the new AP_GAIN
   * - a COMMIT write and a PPDU-start tone leaving the data slice, with the
       COMMIT switching AP_ENABLE
     - the old AP_ENABLE applies to the tone and the new one from the next
       PPDU start
   * - a COMMIT write that switches AP_ENABLE on, and a PPDU-start tone
       at the data head in the next cycle
     - the commit applies, and the tone waits at the head for the a priori
       slice to decide it
   * - an a priori entry of an earlier PPDU and a data head whose tag the
       entry would decide
     - the entry is dropped, the data head waits
   * - a stale a priori entry ahead of the data head's own beat
     - the stale entry is dropped and the own beat joined in one cycle
   * - a COMMIT write that clears AP_ENABLE and a PPDU start that follows a
       tone waiting for its a priori beat
     - the start is refused until the tone ahead of it is decided, and
       leaves without a priori information in the cycle after it is
       accepted
   * - a time-out and the cycle in which a flush would end
     - the port goes on flushing, and a later cycle without an a priori
       beat ends it
   * - a data head waiting for an a priori beat and an a priori beat
       accepted
     - the wait count increases, since the accepted beat is seen from the
       next cycle, and a time-out discards the accepted beat
   * - an AP_ARM write and a PPDU-start tone leaving the data slice before
       the flush has ended
     - the tone's PPDU stays flushed, its enabled tones take zero bytes,
       and joins resume at the next PPDU start
   * - a head that timed out and is still held when the flush ends
     - it takes zero bytes when it leaves, and its PPDU stays flushed
   * - a time-out and reset
     - reset
   * - a CTRL write that sets COMMIT and AP_ARM while a commit is pending
     - PSLVERR, no effect on either
   * - a data framing error and an a priori framing error of one beat
     - each is counted in its own counter (4 and 9) and sets its own flag
   * - an a priori framing error and a PPDU-start tone leaving the data
       slice
     - the error is that of the PPDU-start tone and counts toward the new
       PPDU, counter 9 loads 1
   * - an RU window or shadowed register write while commit is pending
     - PSLVERR, no effect
   * - a write of 1 to COMMIT and the PPDU-start tone that applies the
       pending commit
     - the commit is applied once, the write gets PSLVERR and has no effect
   * - a counter restart and an event of that counter
     - the event counts toward the new PPDU
   * - an IRQ_STATUS clear and a new event of that flag
     - the flag stays set
   * - a channel set discarded while detection reads its bank
     - the bank becomes invalid, the remaining tones of the symbol are
       emitted with zero LLRs and the no-channel bit, a tone accepted in
       or before the cycle of the discard keeps its record, also while it
       waits in the data slice, and a tone waiting for a pair of that set
       is accepted in the next cycle without channel
   * - an output stall and an accepted data or a priori beat
     - the beat is accepted and keeps its latency rule, both TREADYs are
       low in the next cycle and no tone leaves the data slice in it
   * - reset and beats waiting on either port
     - TREADY is low during reset and high in the first cycle after it
