Architecture
============

Hoyos-SD detects one OFDM tone per clock. A tone's four or eight received
samples are derotated, multiplied by the tone's stored ``Q^H``, and searched on a
real-valued tree of eight levels with 16 survivors per level. The survivors
give up to 48 max-log LLRs per tone. When a priori information is enabled,
the host's a priori LLRs of the same bits enter beside the data, add their
penalties to the path metrics of the search, and the LLR port carries the
extrinsic values. Channel estimates take a separate path
through a sorted MMSE QR, also at one tone per clock, into one of two
channel-store banks, while the other bank serves detection.

.. code-block:: text

   channel port -> hsd_ingress -> hsd_sqr -> hsd_chstore (bank written)
                                                 |
   data port ---> hsd_ingress -------------> (bank read)
   a priori port ->    |  |                      |
                       |  +--> a priori buffer --------------+
                       |                         |           |
                       |                    hsd_rotate       |
                       |                         |           |
                       |              hsd_tree: 8 x (hsd_enum -> hsd_kbest)
                       |                         |           |
                       +--> hsd_timing      hsd_llr <--------+
                            (tags, freeze,       |
                             deadline)      hsd_egress -> LLR port
   APB port ----> hsd_regs (registers, RU tables, counters, interrupt)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - hsd_ingress
     - framing of the input ports, the join of each data beat with its a
       priori beat, bank claims and swaps, RU walk, phase capture, tone
       tags, channel-store read, a priori buffer write
   * - hsd_sqr
     - sorted MMSE QR of the extended channel (8x4, or 12x4 at eight chains)
       by complex Givens rotations
   * - hsd_chstore
     - two banks of single-port macros, two records per word, bank states
   * - hsd_rotate
     - derotation, ``z = Q^H y``, column scaling of R, LLR scale, level
       setup with each level's a priori bytes and the product of the a priori
       gain and the noise variance
   * - hsd_enum
     - per level, interference cancellation, slice, a priori weights and
       penalties, and compact child lists after their first two children
   * - hsd_kbest
     - per level, 16-step merge of the child lists into 16 survivors by path
       metric
   * - hsd_tree
     - the eight levels and the delay of each level's row
   * - hsd_llr
     - best candidate and counter-hypotheses by masked minima, extrinsic
       value, labels, scaling, clipping, lane packing, a priori buffer read
   * - hsd_egress
     - slot FIFO and the LLR port
   * - hsd_timing
     - tag delay line, freeze distribution, deadline timers
   * - hsd_regs
     - APB4 registers, shadowed configuration, RU tables, counters, interrupt

Build parameters are held in the package (``hsd_pkg``). Two builds ship from
the same RTL: the 4-chain build (``rtl/hsd.f``) and the 8-chain build
(``rtl/hsd_rx8.f``, define ``HSD_RX8_BUILD``). Both have 4 streams, K = 16,
4,096 tones, a largest PAM of 64 and the same latency. Every unit takes these
sizes as parameters, so that proofs run at K = 4 and small constellations,
and the layout runs on a reduced build of 2 receive chains, 2 streams,
K = 4, 16-QAM and 256 tones, which is not released.

Latency
-------

The data path is one feed-forward pipeline without a loop between tones, and
every stage carries a valid bit. The depth of each unit is fixed in the
package, and the latency ``L`` is their sum. Elaboration of the top level
fails if ``L`` exceeds 400.

.. list-table::
   :header-rows: 1

   * - unit
     - depth (cycles)
   * - hsd_ingress
     - 5
   * - hsd_rotate
     - 16
   * - hsd_enum, per level
     - 19
   * - hsd_kbest, per level
     - 21
   * - hsd_llr
     - 18
   * - hsd_egress
     - 2
   * - L
     - 361

The QR has its own fixed depth and runs beside the data path, so it does not
add to ``L``.

Flow control and freeze
-----------------------

An output stall (TVALID high, TREADY low at the LLR port) in cycle ``c``
drops ``o_data_tready`` and ``o_ap_tready`` in cycle ``c + 1`` through one
register each and keeps every tone in the data slice in that cycle, and
freezes every stage from the ingress boundary onward in cycle ``c + 4``
through a replicated register tree. The data slice and the three ingress
stages behind it never freeze. The slot left empty in cycle ``c + 1``
reaches the boundary
exactly when the freeze of cycle ``c + 4`` applies, so a freeze only ever
holds back an empty slot there, and a tone accepted after the stall is not
delayed by it. The tag delay line in hsd_timing follows the same rule.

The egress FIFO holds five slots and stores every pipeline slot, empty ones
included. It pushes a slot in every cycle in which the last pipeline stage is
not frozen and pops one in every cycle without a stall. An empty head slot is
popped without raising TVALID. The FIFO therefore preserves the spacing of the
tones, and each tone leaves ``L - 1`` cycles after it leaves the data slice
plus the stall cycles from then on. The channel path never freezes.

Channel path
------------

The QR accepts one channel beat per cycle and has a fixed depth of at most
300 cycles, so a full refresh takes 4,096 cycles plus that depth. Its output
records are written into the bank that the channel set claimed when its
first beat was accepted. Each record carries its bank and tone through the
QR, and the store keeps per bank the number of claims whose first record has
not yet left the QR. Records of older sets are recognized from that count and
dropped, so only records of the set that currently owns a bank are written or
counted there.

A macro word holds the records of an even and an odd tone. Each bank is one
RAM wrapper instance of 2,048 words of 1,616 bits, tiled onto 42 macros of
2,048 x 39 bits, so the store uses 84 macros. On the 8-chain build a word is
2,672 bits on 69 macros, 138 in all. Detection reads one word per
pair of tones, which leaves every other cycle of a bank's single port to the
writer. Reads take priority, and the writer holds a small buffer of
completed pairs.

Detection may read a bank whose set is still being written, behind the QR's
write pointer. A tone whose pair is not yet written holds ``o_data_tready``
low until it is, so the worst stall after a swap is about the QR depth. The
read is issued in the never-frozen front of the data pipeline and its result
register is the first frozen stage, so no read result meets a frozen cycle.
The macro model scrambles its output after a cycle without a read, so no
logic can depend on a held output.

RU walk
-------

The RU table has two copies of 256 entries, each held in two macros of
256 x 32 bits. Entries 0 and 1 of each copy are also kept in flip-flops,
written together with the macros. The ingress walks the active copy in the
cycle after a tone is accepted, with a pointer and a prefetch of the next
entries. A symbol start takes entries 0 and 1 from the flip-flops and reads
entry 2 at once, so the walk never waits for a read, even when the next
start follows one beat later. It moves at most one entry per tone, stops at
an entry with the last bit set, and restarts at entry 0 on every symbol. No
loop searches the RAM.

Tone capture
------------

Each tone captures at acceptance its bank, its RU fields, the symbol's phase
and slope, and the active gain and clip value. These travel with the tone, so
a later swap or commit never affects a tone already accepted.

A priori buffer
---------------

The a priori bytes of a tone travel with the tone through hsd_ingress and
hsd_rotate, which hands each level its own bytes in the level's row. hsd_llr
needs every byte again about 340 cycles later. Rather than a delay line of
384 bits, every accepted tone writes its bytes into the a priori buffer at
its slot, the acceptance count modulo 512, and hsd_llr reads them back by
the slot that travels in the tree's side band. The buffer is 512 words of
384 bits in 1R1W register-file macros behind the RAM wrapper
``hsd_ram_1r1w``. A slot is rewritten only after its tone has left, because
fewer than 512 tones are ever in flight.
