Tree search
===========

The tree search takes the eight level rows of a tone and returns its
``K_BEST`` survivors in the order the last merge emitted them. The path
metric of a survivor is its Euclidean distance plus the a priori penalties
of its symbols, so without a priori information the survivors come in
ascending distance as in release 1.1. The search is a chain of eight
levels, each an enumerator (``hsd_enum``) followed by a merge
(``hsd_kbest``). Every level is exactly ``LEVEL_DEPTH`` = ``ENUM_DEPTH`` +
``KBEST_DEPTH`` = 19 + 21 cycles deep, so a tone leaves ``hsd_tree``
exactly 320 unfrozen cycles after it enters, whatever its constellations,
stream count, a priori information or data. The arithmetic follows the *Tree levels* and *K-best
selection* sections of the numerics chapter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - content
   * - ``i_clk``, ``i_rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``i_freeze``
     - in
     - one copy of the freeze per level, all copies equal. Every register
       of the tree holds while it is 1, valid bits included.
   * - ``i_valid``
     - in
     - a tone is presented (ignored while ``i_freeze`` is 1)
   * - ``i_rows``
     - in
     - ``level_row_t`` per level, all rows of the tone in the cycle of
       ``i_valid``
   * - ``i_side``
     - in
     - ``SIDE_W`` bits delayed with the tone and never read
   * - ``o_valid``
     - out
     - the tone leaves
   * - ``o_survivors``
     - out
     - ``survivor_t`` per rank, survivor 0 best, valid ones first
   * - ``o_side``
     - out
     - the tone's sideband
   * - ``o_overflow``
     - out
     - some level saturated a residual ``b`` of a valid parent of this tone

The valid bits of ``o_survivors`` and ``o_overflow`` are forced low while
``o_valid`` is low. The other survivor fields are data and hold no meaning
then. A downstream stage captures the outputs in a cycle where ``o_valid``
is 1 and ``i_freeze`` is 0.

The parameters ``N_STREAM``, ``K_BEST`` and ``PAM_MAX`` default to the
package values and may be reduced for proofs and small builds. A level
keeps its depth at any size, so a reduced tree is ``2 * N_STREAM *
LEVEL_DEPTH`` cycles deep.

Levels and rows
---------------

Level ``l`` detects sorted column ``N_STREAM - 1 - l/2``, the real part
for even ``l``. The root level gets one valid parent at distance 0 with an
all-zero path, and the survivors of each level are the parents of the next
in rank order.

Row ``l`` waits in a delay line of ``l * LEVEL_DEPTH`` stages, so it reaches
its level in the same cycle as its tone. A delay line keeps only what the
level reads: the configuration, ``z``, ``r_diag``, ``inv_r``, the first
``l/2`` off-diagonal entries and the level's six a priori bytes. The others
are zero at the level. The tone's a priori product ``ap_product`` is the
same in every row, so it travels once, in the side band line, and each level
takes it from the segment that its tone is in.

Enumerator
----------

``hsd_enum`` turns every parent into a child list (``child_list_t``) and
makes the list's first two emissions, so the merge receives each list with
its head and next child known. Each parent has its own datapath and the
level's row values are shared. One register stage sits at the input, and
the work below fills the remaining 18 stages. ``hsd_enum`` holds the
per-parent stages 1 to 11 and instantiates ``hsd_enum_list``, which holds
the level setup, the penalties and stages 12 to 18.

.. list-table::
   :header-rows: 1

   * - stage
     - per parent
     - level setup and penalties
   * - 1
     - interference products ``Reff_ij`` times a decided symbol
       (``REFF_W`` x 8 bits, the sign folded into the symbol), ``z`` as the
       first operand
     -
   * - 2
     - the seven operands in two sums of up to four
     -
   * - 3
     - the total of both sums
     -
   * - 4
     - ``b`` saturated to ``B_W`` bits, overflow of valid parents
     -
   * - 5
     - center product ``b * m`` (``B_W`` x 12 bits)
     -
   * - 6
     - arithmetic shift by ``e + 13``, clamp to the constellation, ``s0``
     -
   * - 7
     - ``R * s0``
     -
   * - 8
     - ``e0 = b - R * s0``
     -
   * - 9
     - one-step correction toward the center, only to a symbol inside the
       constellation
     -
   * - 10
     - ``a = min(|e0|, 2^H)`` with ``H = PD_W / 2``, ``clamp``, direction
       ``u``, ray counts capped at ``K_BEST - 1``, and the three partial
       products of ``R^2`` (``R`` split into two halves of ``H / 2`` bits)
     - magnitudes ``q_k = min(|L_k|, 127)`` and hard bits, zero past the
       level's ``n`` bits
   * - 11
     - partial products of ``a^2`` and ``R * a`` (``a`` split into a low part
       of 11 bits and a high part of 10 bits), and ``R^2`` from its parts
     - weights ``w_k = q_k * P * 256`` (one 7 x 31 product per bit)
   * - 12
     - ``a^2`` and ``R * a`` from their parts, ``4R^2``, ``12R^2`` and
       ``8R^2``
     - penalty masks of ``s0``, ``s0 + 2u`` and ``s0 - 2u``, and the flipped
       bit of the first two steps of each ray
   * - 13
     - ``D + a^2`` and the four ray terms ``4R^2 -/+ 4Ra`` and
       ``12R^2 -/+ 4Ra``
     - masked weights added in three pairs
   * - 14
     - ``D + a^2 -/+ 4Ra + 4R^2``, saturated increments
     - sum of the first two pairs
   * - 15
     - ``E0``, ``Et`` and ``Ea`` with their saturation rules
     - ``A(s)`` of the three symbols
   * - 16
     - front metrics ``madd(E, A(s))``
     -
   * - 17
     - first emission (head), its ray steps
     -
   * - 18
     - second emission (next), its ray steps, list register
     -

The products take ``H + 1`` bits of ``a`` and the low ``H`` bits of ``R``.
Each is split so that no multiplier in one stage is wider than 20 x 11 bits,
and the parts are added in the next stage. The metric sums of stages 13 and
14 are ``PM_W + 2`` bits wide and the increment sums ``PD_W + 5`` bits, one
add per stage. When ``R >= 2^H`` the ray fronts are saturated by rule and
the increments and ``8R^2`` are set to ``PD_SAT`` directly, so the products
never need the high bits of ``R``.

A penalty ``A(s)`` is the sum of the weights whose bit disagrees with the
hard bit. The level adds the masked weights in three stages of one add each
(47, 48 and 49 bits). A ray step changes the penalty by the weight of the
one label bit that flips, so the level finds that bit for the first two
steps of each ray at stage 12 and an emission adds ``+w_p`` or ``-w_p`` with
the increment, without a second penalty sum.

An emission picks the least front among the nearest symbol while it is
pending and the rays with children left, ties in the order nearest, toward,
away (``front_pick``). Both rays are stepped in parallel with the
comparison and the picked one is kept, so an emission costs one 50-bit
compare and one three-input add in its stage. The list register holds the
head, the next child, the nearest symbol if still pending, and both rays
past the two emissions. The fields that section *Child lists* of the
numerics chapter leaves unspecified carry whatever the datapath gives.

The products, the center estimate, the correction, the ray terms, the
weights and ``8R^2`` of the emission stages are read by every parent. Each
group of four parents reads its own register copy of them, which synthesis
keeps apart (``dont_touch``).

.. list-table::
   :header-rows: 1

   * - output
     - width
     - content
   * - ``o_valid``
     - 1
     - the tone's lists are at the outputs
   * - ``o_lists``
     - ``K_BEST`` x ``child_list_t``
     - one list per parent, in parent order
   * - ``o_apriori``
     - ``level_apriori_t``
     - ``n`` of the level, hard bits and weights ``w_k`` (zero past ``n``)
   * - ``o_r2x8``
     - ``PD_W``
     - ``8R^2``, ``PD_SAT`` when ``R >= 2^H``
   * - ``o_paths``
     - ``K_BEST`` x ``path_t``
     - the parents' paths, the current and later levels zero
   * - ``o_overflow``
     - 1
     - the residual saturation of a valid parent ORed into the flag carried
       from the previous levels

Every output is registered and belongs to the tone of ``o_valid``, in the
same cycle, ``ENUM_DEPTH`` = 19 unfrozen cycles after the tone's
``i_valid``.

Merge
-----

``hsd_kbest`` merges the ``K_BEST`` child lists of a level into
``K_BEST`` survivors, one survivor per stage. A list arrives with its head
and its next child already emitted by the enumerator, so the entry only
puts the lists into merge form and orders their heads.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - entry: every list in merge form (the gap, next increment and next
       label flip of both rays), and every pair of heads compared (120
       comparators at ``K_BEST`` = 16)
   * - 2
     - rank of each head, the number of heads ahead of it, and for every
       head whether it sorts ahead of the next child of the leading list
   * - 3
     - the lists and those bits are placed in head order by their ranks
   * - 4 to 18
     - merge steps 0 to 14
   * - 19
     - gather: survivor 15 is the head of the last list, and every survivor
       takes its parent's path with its own symbol at the level
   * - 20, 21
     - pad

The order of two heads is their path metric, then their list index (the
parent's rank). Invalid heads (a missing parent or an exhausted list) sort
after every valid head, among themselves by list index. The level's ``8R^2``
and a priori setup (``level_apriori_t``) travel beside the lists to every
step.

A merge step (``hsd_kbest_step``) holds the lists in head order, and with
them a select bit for each position after the first, set where the head
sorts ahead of the next child of the first list. It emits the head of the
first list as its survivor and moves that list forward by one child. The
next child becomes the list's head, and the list is placed behind the lists
whose select bit is set, which move up by one position. In the same cycle
the list advance (``hsd_list_advance``) chooses the list's new next child
from its three fronts (the nearest symbol while it is pending, the toward
ray and the away ray, least metric, ties in that order) and steps the ray
it came from.

The select bits are made one step early, so the placement multiplexers are
driven from a register. The next step is led by the list at position 1
when its head sorts ahead of the moved list's new head, and by the moved
list otherwise. A step therefore compares every head, and the moved list's
new head, with the next child of the list at position 1. It also compares
every head with each of the three fronts of the moved list and with an
exhausted list's key, and the list advance's choice only selects among
these results. The step's select path is therefore one comparison and
multiplexing, and the ray's additions run beside it from registered values
into the placement multiplexers. A step of ``n > 2`` lists holds
``4n - 7`` comparators of ``PM_W + KIDX_W + 1`` bits (valid, metric and list
index), ``n - 2`` comparators against the exhausted key, and the three
``PM_W``-bit comparators of the front choice.

Stage 2 makes the select bits of the first step. The leading list is the
one whose head no other head sorts ahead of, and every head is compared
with its next child. Stage 3 moves these bits with the lists. The parents'
paths wait for the gather in a delay line that holds only the levels above
the merge's own level.

After step ``s`` only ``K_BEST - s - 1`` survivors remain to be taken, and a
list rises by at most one position per step, so a list at position
``K_BEST - s - 1`` or later can never be emitted and is dropped. The step
arrays shrink from 16 lists to one.

The survivors are the emitted children in emission order, and invalid
survivors come last. When every list is non-decreasing, which holds for
every list without a priori information, the result equals the least
``K_BEST`` children of all lists, sorted by metric, then list index, then
position in the list. With a priori information a list can fall along a
ray, and the survivors are then not sorted by metric.

.. list-table:: State per list
   :header-rows: 1

   * - field
     - bits
     - content
   * - ``index``
     - 4
     - rank of the parent
   * - ``up``
     - 1
     - direction ``u`` of the toward ray
   * - ``head``
     - ``PM_W + 8``
     - valid, metric and symbol of the child emitted next
   * - ``next``
     - ``PM_W + 8``
     - valid, metric and symbol of the child after it
   * - ``nearest``
     - ``PM_W + 8``
     - the nearest symbol and its metric, valid while it is pending
   * - ``toward``, ``away``
     - ``2 x 154``
     - per ray, as below, counting only children past ``head`` and
       ``next``

.. list-table:: State per ray
   :header-rows: 1

   * - field
     - bits
     - content
   * - ``metric``
     - ``PM_W``
     - metric of the front
   * - ``infinite``
     - 1
     - the Euclidean increment of the front's step is ``PD_SAT``
   * - ``gap``
     - ``WEIGHT_W + 2``, signed
     - Euclidean increment plus penalty change of the front's step
   * - ``delta_next``
     - ``PD_W``
     - Euclidean increment of the step after it
   * - ``flip_next``
     - 4
     - the label bit that the step after it flips, and whether the penalty
       rises
   * - ``symbol``, ``count``
     - 7, 4
     - front symbol and number of children left

A ray step sets the front metric to ``PM_SAT`` when ``infinite`` is set and
to ``madd(metric, gap)`` otherwise, the new gap to ``delta_next`` plus or
minus the weight that ``flip_next`` names, ``delta_next`` to
``usat(delta_next + 8R^2, PD_W)``, and ``flip_next`` to the flip of the step
two symbols further on. The symbol moves by ``+/-2`` and the count by one.
This gives exactly the ray step of the *Tree levels* section of the
numerics chapter for every front that is still emitted. The penalty change
of a step is ``+/-w_p`` of the one label bit ``p`` it flips. With ``i`` the
PAM index of the step's first symbol (bits ``n:1`` of the symbol with bit
``n - 1`` inverted), a step up flips label bit ``j``, the number of
trailing ones of ``i``, and a step down the number of trailing zeros. The
new value of that bit is ``i[j+1]``, inverted for a step up, the bit is
``b_(n-1-j)``, and the penalty rises when the new value differs from its
hard bit. The fields of an empty ray and of an invalid list are never read.

Freeze and reset
----------------

Every register of the tree loads only while ``i_freeze`` is 0. Bit ``l``
drives level ``l``, the delay line of its row and one 40-stage segment of
the sideband line, which keeps the fan-out of each copy to one level. Reset
clears the valid bits alone. Datapath registers
have no reset, and nothing downstream reads them without a valid bit.

Assertions
----------

The units check the following at every clock while the data is valid.
Each one is also written as a single clocked expression.

* Every symbol a list can emit is odd and inside the constellation, and a
  level with ``n = 0`` has the single child 0.
* Without a priori weights, a list's first child is never behind the front
  of either ray, and a ray never steps to a smaller metric.
* Each of the enumerator's two emissions takes an open front, and every
  front ahead of it in the tie order nearest, toward, away is strictly
  heavier.
* The ranks at entry are distinct, and the lists of every merge step are in
  head order.
* Every select bit that a merge step receives equals the comparison of its
  head with the next child of the first list.
* Without a priori weights at the level, a popped head is never below the
  head popped before it, and the survivors are ascending.
* The valid survivors come first, and every tone leaves the tree with at
  least one valid survivor.
* The freeze copies agree.

With a priori weights a list's metrics need not be non-decreasing, and the
merge then emits at every step the least current head, which the select-bit
and head-order checks cover. Without them, a list that is not
non-decreasing breaks the merge order, and the order checks report it. This
can only happen when ``inv_r`` is off from ``1 / Reff_ii`` by more than the
one-step correction covers.
