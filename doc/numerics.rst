Numerics
========

Every value in the detector is an integer with a fixed scale. The bit-true
reference model follows the rules below exactly, so any change here is a
change of the model too. The sorted QR has its own chapter (see *QR
arithmetic*).

Conventions
-----------

``rnd(x, s)`` is round half up, ``floor((x + 2^(s-1)) / 2^s)`` for ``s > 0``
and ``x`` for ``s = 0``. It is computed with an arithmetic right shift, so
negative halves round toward positive infinity.

``sat(x, W)`` clamps a signed value to ``[-2^(W-1), 2^(W-1) - 1]``.
``usat(x, W)`` clamps an unsigned value to ``[0, 2^W - 1]``. Every
saturation that changes a value raises the overflow event of the unit that
performed it, unless this chapter says otherwise.

``bl(x)`` is the bit length of a positive integer (``bl(1) = 1``).

A *recip* value is a 12-bit mantissa ``m`` and a 4-bit exponent ``e`` with
the value ``m * 2^-(e + 12)``. A normalized recip has ``2048 <= m <= 4095``.

Input scales
------------

Channel coefficients and data samples are 12-bit two's complement integers.
Their least significant bit is the unit of the detector, written LSB below.
A data sample and a channel coefficient share this scale, so
``y = H * x + n`` holds with ``x`` of unit average energy.

The noise-variance code ``nv`` is a 16-bit unsigned integer. The code 0 is
read as 1, and ``nv_eff = max(nv, 1)``. The noise variance per complex
receive sample is ``sigma^2 = 16 * nv_eff`` LSB squared, so the code covers
a noise standard deviation from 4 LSB to 1,024 LSB.

Constellations
--------------

Each axis carries an M-PAM with ``M = 2^n`` and ``n`` bits, where ``n`` is 1
for BPSK (real axis only, the imaginary axis has ``n = 0``), 1 for QPSK, and
2 to 6 for 16-QAM to 4096-QAM. Symbols are odd integers
``s in {-(M-1), ..., -1, +1, ..., M-1}``. The single symbol of an axis with
``n = 0`` is 0.

The normalized symbol is ``kmod * s`` with ``kmod = 1 / sqrt(Es)`` and ``Es``
equal to 1 for BPSK and ``2 * (M^2 - 1) / 3`` for the square QAMs. The
package holds ``kmod`` as unsigned Q1.17 (``KMOD_TABLE``) and ``sqrt(Es)`` as
unsigned Q6.10 (``IKMOD_TABLE``), each rounded to the nearest integer. The
reserved code 7 decodes as 4096-QAM.

Gray labels
-----------

The PAM index of symbol ``s`` is ``i = (s + M - 1) / 2`` (0 for the most
negative symbol). Its label is the low ``n`` bits of ``GRAY_TABLE[i]``,
which is ``i XOR (i >> 1)``. Bit ``b_k`` of the axis (``k = 0 .. n-1``) is
label bit ``n - 1 - k``, so ``b_0`` is the most significant. A stream's LLRs
are numbered real axis first: ``b_0 .. b_(n-1)`` of the real axis, then
``b_0 .. b_(n-1)`` of the imaginary axis as LLRs ``n .. 2n-1``. This is the
per-axis mapping of IEEE 802.11-2020, 17.3.5.8, extended to 1024-QAM and
4096-QAM as in IEEE 802.11ax and 802.11be.

Channel record
--------------

The QR writes one record per tone (``record_t``).

.. list-table::
   :header-rows: 1

   * - field
     - format
     - value
   * - ``r_diag[i]``
     - unsigned ``R_W`` bit
     - ``R_ii`` in units of LSB/4, positive
   * - ``r_offdiag[k]``
     - complex, signed ``R_W`` bit parts
     - ``R_ij`` for ``i < j`` in units of LSB/4, row-major order
       (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
   * - ``qh[i][k]``
     - complex, signed Q1.14 parts
     - row ``i``, column ``k`` of the top ``N_STREAM`` x ``N_RX`` block of
       ``Q^H``
   * - ``perm[i]``
     - 2 bit
     - original stream of sorted column ``i``
   * - ``inv_noise``
     - recip
     - ``1 / nv_eff``
   * - ``noise_var``
     - unsigned 16 bit
     - ``nv_eff``

``R_W`` is 16 on the 4-chain build and 17 on the 8-chain build, where two
equal full-scale columns give an off-diagonal of 32,768. Column ``i`` of
``R`` is the sorted column ``i``. The sort puts the weakest column first, so
sorted column 3 is the strongest.

Derotation
----------

A symbol's first beat carries the common phase ``phi`` (16 bit unsigned,
units of 2^-16 turn) and the slope ``slope`` (16 bit signed, units of 2^-24
turn per tone). For tone ``t`` the angle accumulator is

``A = (phi * 2^8 + slope * (t - N_TONE / 2)) mod 2^24``

where ``N_TONE / 2`` is 2048 at the 4-chain and 8-chain builds, and
``a = A >> 12`` selects one of 4,096 angles. The rotator uses
``c = round(16384 * cos(2 pi a / 4096))`` and
``s = round(16384 * sin(2 pi a / 4096))`` (round half away from zero, from a
generated constant table). The derotated sample in detection units is

``y'_re = sat(rnd(y_re * c + y_im * s, 10), 18)``
``y'_im = sat(rnd(y_im * c - y_re * s, 10), 18)``

which is ``y * exp(-j 2 pi a / 4096)`` in units of LSB/16.

Detection units
---------------

The tree works in units of LSB/256 (``D_FRAC = 8``) for ``z``, ``R`` and
residuals, and in units of LSB squared/65536 for distances, so the square of
a residual is a distance without rescaling.

``z_i = sat(rnd(sum_k (qh[i][k] * y'_k), 10), 24)`` for each part, with the
complex product written out (``re = qr*yr - qi*yi``, ``im = qr*yi + qi*yr``)
and the sum taken exactly before the rounding.

The sum over ``k`` is exact for any record. A product is 34 bits and a
complex term 35 bits. Each level of the adder tree widens by one bit until
it holds all ``N_RX`` terms.

.. list-table::
   :header-rows: 1

   * - build
     - pairs
     - quads
     - full sum
   * - reduced (2 chains)
     - 36
     - none
     - 36
   * - 4-chain
     - 36
     - none
     - 37
   * - 8-chain
     - 36
     - 37
     - 38

For a record from the QR, ``Q^H`` holds the top rows of a matrix with
orthonormal columns, so ``|z_i| <= ||y'||`` up to the rounding of ``qh``
and of the derotation. With 12-bit samples this bound is
``2048 * sqrt(2 N_RX)`` LSB, which is 2^21 LSB/256 at eight chains and
about 1.48 * 10^6 at four, against a limit of ``2^23 - 1``. ``z`` therefore
never saturates for legal input.

The R columns are scaled by the constellation of their stream,
``kmod_j = KMOD_TABLE[mod(perm[j])]``:

``Reff_ii = rnd(r_diag[i] * kmod_i, 11)``, ``Reff_ij = rnd(R_ij * kmod_j, 11)``
per part. These fit 24 bits and never saturate. Since ``r_diag`` is at least
16, ``Reff_ii`` is at least 20.

The reciprocal of the scaled diagonal is taken from the rounded value, so
that the slice below is consistent with the distances. With
``(y, s, t) = rsqrt(Reff_ii^2, 48)`` of the *QR arithmetic* chapter, the
5-bit recip ``inv_r_eff`` (value ``m * 2^-(e + 12)`` per LSB/256) has the
mantissa ``y >> 6`` and the exponent ``23 - t``. The exponent lies in 4 to
22, and the relative error is below ``2^-11 + 2.5e-5``. A zero ``Reff_ii``
(a tone without a channel) gives the mantissa 0 and the exponent 31.

A stream beyond the tone's stream count, and the imaginary axis of a BPSK
stream, is detected as a single symbol 0 (``n = 0``). Its R column is still
scaled with the constellation code of its RU entry.

LLR scale
---------

The LLR gain register ``G`` is unsigned Q8.8. With ``(m, e)`` the record's
``inv_noise``, ``p = G * m`` (28 bit). With ``b = bl(p)`` the scale mantissa
is ``p >> max(b - 16, 0)`` and the exponent is
``e + 20 - max(b - 16, 0)``, so the scale is
``mantissa * 2^-(exponent + 20)``. A zero gain gives a zero mantissa and
exponent 0. The scale maps a distance difference in units of LSB
squared/65536 to ``G`` times the natural max-log LLR ``Delta / sigma^2``.

A priori setup
--------------

Distances and path metrics share the unit LSB squared/65536, in which
``sigma^2 = 16 * nv_eff`` LSB squared is ``nv_eff * 2^20``. The a priori
gain ``gain_A`` is the unsigned Q3.12 code ``g`` of the APRIORI register
(15 bit, at most ``8 - 2^-12``), which a tone captures at acceptance. Each
tone forms the product

``P = g * noise_var``

exactly in 31 bits (``AP_PRODUCT_W``). A tone without a channel has
``P = 0``.

An a priori byte ``L`` is a signed 8-bit value with the scale and sign of an
LLR (positive favours 0). Its magnitude is ``q = min(|L|, 127)``, so -128 is
read as -127, and its hard bit is ``h = 1`` for ``L < 0`` and 0 otherwise.
The weight of the bit, in metric units, is

``w = q * P * 256``

which is exactly ``|L| * gain_A * sigma^2``. It fits 46 bits
(``WEIGHT_W``), and its low 8 bits are 0. A zero byte gives ``w = 0``, and a
tone whose data beat was not joined with an a priori beat has all bytes 0.

Level ``l`` with stream ``t`` and ``n`` bits takes the byte of bit ``b_k``
from lane ``t`` of the tone's a priori beat, byte ``k`` for a real level and
byte ``n + k`` for an imaginary level, the LLR numbering of section *Gray
labels*. Bytes of bits that the level does not carry are ignored, so their
weights are 0, and a level with ``n = 0`` has no weights. Every parent of a
level sees the same weights and hard bits.

The penalty of a symbol ``s`` of the level is

``A(s) = sum_{k < n} w_k * (b_k(s) XOR h_k)``

with ``b_k(s)`` the label bit of section *Gray labels*. It is below 2^49
(``APEN_W``). For a symbol outside the constellation ``A(s) = 0``. Two
neighbouring symbols ``s`` and ``s + 2`` differ in one label bit ``p``, so
``A(s + 2) - A(s)`` is ``+w_p`` or ``-w_p``, positive when the new label
bit differs from ``h_p``.

No path metric saturates for ``nv_eff`` up to 16,384, every gain code,
every ``|L|`` up to 127 and a Euclidean part below 2^48. The penalties of
48 bits add at most ``48 * 127 * 32,767 * 16,384 * 256``, about
``8.4 * 10^14``, which is below ``2^50 - 2^48``. A noise code of 16,384 is
``sigma = 512`` LSB, at which the signal of the accuracy runs (channel
coefficients of rms 256 LSB and four unit-energy streams) has an SNR of
0 dB per receive antenna.

Tree levels
-----------

Level ``l`` (0 to 7) detects sorted column ``i = 3 - floor(l / 2)``, real
part for even ``l`` and imaginary part for odd ``l``. The path of a survivor
holds one symbol per level. A complex symbol of column ``j`` has
``s_j = path[2(3-j)] + j * path[2(3-j)+1]``.

For a parent with path ``P`` and path metric ``D``, level ``l`` first forms the
residual

``b = sat(z_i.part - I, 26)``, where ``I = sum_{j>i} (Reff_ij.re * s_j.re - Reff_ij.im * s_j.im)``
for the real part and ``I = sum_{j>i} (Reff_ij.re * s_j.im + Reff_ij.im * s_j.re)``
for the imaginary part, summed exactly.

Center and slice, for a level with ``n > 0``, ``R = Reff_ii`` and
``(m, e) = inv_r_eff_i``:

#. ``s0 = 2 * ((b * m) >> (e + 13)) + 1`` with an arithmetic shift, then
   clamped to ``[-(M-1), M-1]``.
#. ``e0 = b - R * s0`` exactly.
#. If ``|e0| > R`` and ``s0 + 2 * sign(e0)`` lies inside the constellation,
   ``s0`` moves by ``2 * sign(e0)`` and ``e0`` by ``-2 * sign(e0) * R``.

For a level with ``n = 0``, ``s0 = 0`` and ``e0 = b``.

A priori penalty
~~~~~~~~~~~~~~~~

Path metrics (parent ``D``, children, ray fronts, survivors) are
``PM_W`` = 50 bits wide, with ``PM_SAT = 2^50 - 1``. Euclidean increments
keep their 40-bit format (``PD_W``, ``PD_SAT = 2^40 - 1``), and an increment
equal to ``PD_SAT`` stands for an infinite one. Metrics add with

``madd(m, x) = PM_SAT`` if ``m = PM_SAT``, else ``usat(m + x, 50)``, for a
signed ``x``.

With ``sigma^2 = 16 * nv_eff`` LSB squared, which is ``nv_eff * 2^20``
metric units, the tone's product ``P = gain_A * nv_eff`` (31 bits, gain code
times noise code, exact) turns an a priori byte ``L`` of bit ``b_k`` into
the weight

``w_k = min(|L|, 127) * P * 256`` (46 bits, the low 8 bits zero),

which is ``|L_A| * gain_A * sigma^2`` in metric units. The hard bit is
``h_k = 1`` when ``L < 0``. A bit ``k >= n`` of the level has ``w_k = 0``
and ``h_k = 0``, whatever its byte. The byte of ``b_k`` is byte ``k`` of
the stream's lane on the real axis and byte ``n + k`` on the imaginary
axis. The penalty of a symbol ``s`` inside the constellation is

``A(s) = sum_{k < n} w_k * (b_k(s) XOR h_k)``,

below ``2^49``, and 0 outside the constellation.

No path metric saturates for ``nv_eff <= 16,384`` (``sigma`` = 512 LSB),
every gain code, every ``|L_A| <= 127`` and a Euclidean part below
``2^48``, because ``48 * 127 * 32,767 * 16,384 * 256`` (about ``8.4e14``)
stays below ``2^50 - 2^48``. At ``sigma`` = 512 LSB, with channel
coefficients of rms 256 LSB and four unit-energy streams, the SNR per
receive antenna is 0 dB.

Child lists
~~~~~~~~~~~

With ``a = min(|e0|, 2^20)``, ``clamp = |e0| >= 2^20`` and
``large = R >= 2^20``, and all arithmetic exact before each saturation,
the list of a parent starts from three fronts.

.. list-table::
   :header-rows: 1

   * - front
     - symbol
     - Euclidean metric ``E``
     - front metric
     - increment
     - children
   * - nearest
     - ``s0``
     - ``E0 = usat(D + a^2, 50)``, ``PM_SAT`` if ``D = PM_SAT`` or clamp
     - ``madd(E0, A(s0))``
     -
     - one
   * - toward
     - ``s0 + 2u``
     - ``Et = usat(D + a^2 - 4Ra + 4R^2, 50)``, ``PM_SAT`` if
       ``D = PM_SAT``, large or clamp
     - ``madd(Et, A(s0 + 2u))``
     - ``usat(12R^2 - 4Ra, 40)``, ``PD_SAT`` if large
     - symbols beyond ``s0`` in direction ``u``
   * - away
     - ``s0 - 2u``
     - ``Ea = usat(D + a^2 + 4Ra + 4R^2, 50)``, ``PM_SAT`` if
       ``D = PM_SAT``, large or clamp
     - ``madd(Ea, A(s0 - 2u))``
     - ``usat(12R^2 + 4Ra, 40)``, ``PD_SAT`` if large
     - symbols beyond ``s0`` in direction ``-u``

Here ``u = +1`` if ``e0 >= 0`` and ``u = -1`` otherwise, and each ray count
is capped at ``K - 1``. A level with ``n = 0`` has ``s0 = 0``, ``e0 = b``,
the nearest metric ``E0`` and two empty rays.

A ray with front ``s``, metric ``m``, increment ``x``, count ``c > 0`` and
step ``d`` (``2u`` toward, ``-2u`` away) steps to

``m' = PM_SAT`` if ``x = PD_SAT``, else ``madd(m, x + A(s + d) - A(s))``,
``x' = usat(x + 8R^2, 40)``, ``s' = s + d`` and ``c' = c - 1``,

where ``8R^2`` is ``PD_SAT`` when large. Inside the constellation
``A(s + d) - A(s)`` is ``+w_p`` or ``-w_p`` for the one bit ``p`` whose
label differs between ``s`` and ``s + d``, positive when the new label bit
differs from ``h_p``.

A list emits at each step the least metric among the available fronts (the
nearest symbol while pending, a ray while its count is above 0), ties in
the order nearest, toward, away. The emitted front leaves the list and its
ray steps. Without a priori information the nearest symbol comes first and
the list is non-decreasing, exactly the order of release 1.1. With a priori
information a list need not be non-decreasing. The saturation of metrics
and increments is not an overflow event.

The enumerator delivers each list after its first two emissions. The head
is the first emission and the next child the second, which is valid when
the list has a second child. The nearest symbol is still pending when both
emissions came from rays, and the rays hold their state past both
emissions. Tests leave every field of an invalid list except its valid bit
unspecified, as well as the next child's metric and symbol when it is
invalid, the nearest symbol's metric and symbol when it is not pending, and
the metric, increment and symbol of an empty ray.

K-best selection
----------------

A level holds one list per parent, indexed by the parent's rank (the root
level has one parent with metric 0 and an empty path). It takes ``K``
steps. Each step emits the least current head of all lists, comparing valid
before invalid, then the path metric, then the list index, and advances
that list by its list order. A missing parent or an exhausted list gives
nothing. The survivors are the ``K`` emitted children in emission order,
survivor 0 first, and survivors past the last available child are invalid.
A survivor's path is its parent's path with ``path[l] = s``, and its metric
is the child's path metric (``PM_W`` bits).

When every list is non-decreasing, in particular when the level has no a
priori weight, the survivors are the ``K`` least children of all lists in
ascending metric, ties to the lower list index, then to the earlier position
in the list. With a priori information a list need not be non-decreasing,
so the survivors need not be sorted and need not be the ``K`` least. BPSK
and QPSK lists, with at most two children, are always sorted.

LLRs
----

The best candidate is the valid survivor with the least path metric, the
lowest index on a tie. Survivors leave the tree in emission order, which is
not sorted by metric when a priori information steers the search. For every
bit ``b_k`` of every used axis, the counter-hypothesis is the valid survivor
with the least metric among those whose bit differs from the best
candidate's, again the lowest index on a tie. A bit has no
counter-hypothesis when no valid survivor's bit differs or when the least
such metric is the saturated metric ``2^50 - 1`` (``PM_SAT``). With ``M_b``
and ``M_c`` the metrics of the best candidate and the counter-hypothesis,
``Delta = M_c - M_b``, which is never negative and fits 50 bits.

The port carries the extrinsic LLR, formed in metric units before scaling
and limiting. With ``w`` and ``h`` the weight and hard bit of the bit's a
priori byte (section *A priori setup*), ``c`` the best candidate's bit and
``s = +1`` when ``c = h`` and ``-1`` otherwise,

``v = Delta - s * w``

exactly, a signed value with ``|v| < 2^51``. With the tone's LLR scale
``(m, e)`` the magnitude is

``mag = min(max(rnd(|v| * m, e + 20), 1), 127)``

and the LLR is ``+mag`` when ``(c = 0) XOR (v < 0)`` and ``-mag``
otherwise, so a positive LLR favours 0. The subtraction comes before the
limit to 127 because a limited a posteriori value minus the a priori part
would be wrong whenever the a posteriori value saturates, and ``w`` is the
penalty that the tree applied, so a damped ``gain_A`` is taken out exactly.

A bit without a counter-hypothesis takes the clip register value as its
magnitude and the sign of ``c`` (positive for ``c = 0``), with no
subtraction. A clip value of 0 is read as 1. When the best candidate's
metric is itself ``PM_SAT`` (every survivor saturated, as for a received
point far outside the constellation), a bit with a valid survivor of the
other value takes magnitude 1 with the sign of ``c``, no clip, no
subtraction and no saturation event, which is release 1.1's value for
``Delta = 0``, and a bit without one clips as above. A zero LLR and the value -128
are never emitted.

When every weight of a tone is 0 the survivors are sorted, survivor 0 is the
best candidate, the counter-hypothesis is the first valid survivor whose bit
differs, ``v = Delta`` and every sign agrees with the best candidate. These
are the LLRs of release 1.1, except on tones where release 1.1 saturated a
distance at ``2^40 - 1``, which the 50-bit metric now holds unsaturated.
With a priori information the sign differs from the best candidate's bit
exactly when ``v < 0``. When the host sets ``gain_A`` to the inverse of the
LLR gain, the a posteriori LLR is the output plus the a priori byte. With a
damped ``gain_A`` the output is the a posteriori value minus the part of
the a priori information that the tree applied.

LLR ``j`` of stream ``t`` is byte ``j`` of lane ``t``. Bytes beyond ``2n`` of
a lane, all bytes of a lane beyond the stream count, and every byte of a
skipped or inactive tone are 0 with their TKEEP bits low. A
tone detected with no valid channel bank has the TKEEP bits of the LLRs that
its used lanes carry high, all LLRs 0 and its no-channel TUSER bit set.
