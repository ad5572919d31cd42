Numerics
========

Every rule in this chapter is bit-exact. The reference model implements the same rules, and the
RTL and the model must agree on every bit of every output and record.

Fixed-point formats
-------------------

Antenna samples, channel coefficients and layer symbols are 16-bit two's complement I/Q values.
The real part occupies bits 15:0 and the imaginary part bits 31:16 of a 32-bit word. Samples and
channel coefficients are Q1.15 (value = integer / 2^15). Uplink layer outputs ``x`` are Q4.12
(value = integer / 2^12).

Fixed-point rounding in this block is always *round half up*: a value ``v`` shifted right by
``s > 0`` bits becomes ``(v + 2^(s-1)) >>> s`` (arithmetic shift). A shift of zero leaves the
value unchanged, and a negative shift is a left shift. A result outside [-32768, 32767] saturates
to the nearer limit. Real and imaginary parts are rounded and saturated independently. A right
shift of 48 or more bits gives 0 (before saturation).

binary32 operators
------------------

All floating-point arithmetic is IEEE 754 binary32 with the following restrictions. They hold for
every operator in the block (``fadd``, ``fsub``, ``fmul``, ``recip``, ``rsqrt``, ``fix2f``,
``f2fix``) and for the reference model.

* Rounding is to nearest, ties to even.
* A subnormal input is treated as a zero of the same sign.
* A result whose exact magnitude is below 2^-126 (tininess before rounding) is replaced by a zero
  of the sign of the exact result. A result that rounds to a magnitude above the largest finite
  value is an infinity of that sign.
* Any NaN result is the canonical quiet NaN 0x7fc00000. A NaN input gives the canonical NaN.
* ``fadd(x, -x)`` for finite ``x`` is +0. ``fadd(+0, -0)`` is +0 and ``fadd(-0, -0)`` is -0.
* ``fsub(a, b)`` is ``fadd(a, b')`` where ``b'`` is ``b`` with its sign bit inverted (also for a
  NaN or zero ``b``).
* ``fmul(0, inf)`` and ``inf - inf`` are NaN. Other infinite cases follow IEEE 754.
* No operation is fused. ``a*b + c`` is ``fadd(fmul(a, b), c)``.
* A compare (``<=``, ``<``, largest) treats a subnormal operand as a zero of its sign and -0 as
  equal to +0. It is false when either operand is NaN, unless stated otherwise.

Complex operations are built from these with a fixed order:

* ``cmul(a, b) = (fsub(fmul(ar, br), fmul(ai, bi)), fadd(fmul(ar, bi), fmul(ai, br)))``
* ``cmsub(c, a, b) = (fsub(cr, fsub(fmul(ar, br), fmul(ai, bi))), fsub(ci, fadd(fmul(ar, bi),
  fmul(ai, br))))`` (the multiply-subtract of a Gauss-Jordan lane)
* ``mag2(a) = fadd(fmul(ar, ar), fmul(ai, ai))``
* ``cscale(a, s) = (fmul(ar, s), fmul(ai, s))`` for a real ``s``

Reciprocal
~~~~~~~~~~

``recip(x)`` handles special inputs first: ``x = +-0`` gives ``+-inf``, ``+-inf`` gives ``+-0``,
NaN gives NaN. For a finite nonzero ``x`` with biased exponent ``E`` (1 to 254) and fraction
``f``, a biased exponent of 253 or 254 gives a zero of the sign of ``x``. Otherwise the seed is

``m = RECIP_SEED[f[22:16]]`` (128 entries, 8 bits), ``x0`` = sign of ``x``, biased exponent
``253 - E``, fraction ``{m, 15'b0}``,

where entry ``i`` is ``round(131072 / (257 + 2i)) - 256`` (round half up, a result
from 0 to 254). Two Newton-Raphson steps follow, each ``e = fsub(2, fmul(|x|, xi)); x(i+1) =
fmul(xi, e)`` computed on the magnitude with the sign applied at the end. The result is ``x2``.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``rsqrt(x)``: ``+0`` or ``-0`` gives ``+inf``, ``+inf`` gives ``+0``, a negative nonzero input or
NaN gives NaN. A finite positive ``x`` is ``1.f * 2^q``. With ``u = q mod 2`` (0 or 1) the seed
index is ``{u, f[22:17]}`` (128 entries of 8 bits), and the seed is ``y0 = (1 + RSQRT_SEED[idx] /
256) * 2^(-(q - u) / 2 - 1)``. Entry ``idx`` with ``j = f[22:17]`` holds ``round(512 / sqrt((1 +
(2j + 1) / 128) * 2^u)) - 256`` (round half up, clamped to 0 to 255). Two Newton-Raphson steps
follow, each ``t = fmul(x, yi); t = fmul(t, yi); t = fmul(0.5, t); t = fsub(1.5, t); y(i+1) =
fmul(yi, t)``.

Conversions
~~~~~~~~~~~

``fix2f(v, k)`` converts a signed integer ``v`` (up to 48 bits) scaled by ``2^-k`` to binary32
with the rules above. ``f2fix(x, s)`` converts a binary32 ``x`` to a 16-bit integer
``round_half_up(x * 2^s)`` with saturation, where ``s`` is an integer. A zero, NaN or infinite
``x`` gives 0, +32767 or -32768 as follows: zero and NaN give 0, +inf gives 32767, -inf gives
-32768.

Uplink signal chain
-------------------

Let ``N`` be the antenna count, ``L`` the layer count, ``h`` the channel (N x L, Q1.15 integers
``h_int``), ``y`` the samples (Q1.15 integers) and ``sigma2`` the binary32 noise variance of the
descriptor.

Gram
~~~~

``acc_ij = sum over a of conj(h_int[a][i]) * h_int[a][j]``, exact in 48 bits, for every antenna
``a`` of the group's channel block. The binary32 Gram element is ``G_ij = fix2f(acc_ij, 30)``
for ``i <= j``. The lower triangle is the conjugate of the upper triangle (``G_ji = (G_ijr,
-G_iji)``), and the imaginary part of a diagonal element is zero.

Loading
~~~~~~~

* ``dmax`` is the largest ``G_ii`` (binary32 compare, all being non-negative).
* The base loading is ``lambda0 = sigma2`` for MMSE and ``lambda0 = 0`` for ZF. A subnormal
  ``sigma2`` is replaced by a zero of its sign here and in the factors, so the record carries that
  zero as ``lambda``.
* On a retry ``lambda = fadd(lambda0, fmul(RETRY_LOAD, dmax))``, otherwise ``lambda =
  lambda0``.
* The diagonal becomes ``fadd(G_ii, lambda)`` (an exact zero added for ZF without retry).
* ``ref = max over i of the loaded diagonal``, ``ref2 = fmul(ref, ref)``, ``thresh =
  fmul(PIVOT_THRESH, ref2)``.
* If ``ref <= REF_FLOOR`` the group is singular without inversion (record flag REF_FLOOR and
  SINGULAR).

Gauss-Jordan inversion
~~~~~~~~~~~~~~~~~~~~~~

The loaded matrix ``A`` (n x n, n = L) is inverted in place. ``piv`` is the set of rows that have
served as pivot rows. For ``k = 0 .. n-1``:

1. For every row ``i`` not in ``piv``, ``m_i = mag2(A[i][k])``. The pivot row ``r`` is the row
   with the largest ``m_i`` (unsigned compare of the binary32 bit patterns), the lowest row index
   on a tie. ``perm[k] = r``.
2. If ``m_r <= thresh`` (binary32 compare) the inversion fails.
3. ``rr = recip(m_r)``, ``inv = (fmul(A[r][k]r, rr), fmul(-A[r][k]i, rr))`` (the negation is a
   sign flip).
4. Normalization: ``A[r][j] = cmul(A[r][j], inv)`` for every ``j != k``, and ``A[r][k] = inv``.
5. Elimination: for every row ``i != r``, with ``mult = A[i][k]`` taken before the step,
   ``A[i][j] = cmsub(A[i][j], mult, A[r][j])`` for every ``j != k`` (using the normalized pivot
   row), and ``A[i][k] = cmsub(0, mult, inv)``.

Rows are never moved. The inverse is ``B[k][j] = A[perm[k]][q]`` where ``q`` is the step at which
row ``j`` was the pivot row (``perm[q] = j``).

A failed inversion is retried once with the retry loading, from a fresh Gram. A second failure
gives ``B = 0`` and the record flag SINGULAR. A group at the reference floor is not retried. A
job takes at most RETRY_MAX retries, granted in group order (interface chapter, Admission), and a
failed group beyond them gets ``B = 0``, SINGULAR and RETRY_DENIED with its first loading.

Factors
~~~~~~~

For every layer ``k`` (row ``k`` of ``B``, ``Bkk`` its real diagonal value):

* ``s_k``: four partial sums ``p[0..3]`` start at +0. For ``j = 0 .. n-1`` in order, ``p[j mod 4]
  = fadd(p[j mod 4], mag2(B[k][j]))``, and then ``s_k = fadd(fadd(p0, p1), fadd(p2, p3))``.
* ``mu = fsub(1, fmul(lambda, Bkk))``.
* ``t1 = fsub(Bkk, fmul(lambda, s_k))``.
* ``den = fadd(fmul(sigma2, t1), fmul(fmul(lambda, lambda), fsub(s_k, fmul(Bkk, Bkk))))``.
* If ``mu <= MMSE_FLOOR`` (binary32 compare, any sign, NaN counts as below): ``d = 0``,
  ``sinr = 0``, the layer is flagged (record flag LAYER_FLOOR and the layer's bit in the floor
  mask).
* Otherwise ``d = recip(mu)``. If ``den <= 0`` or ``den`` is NaN, ``sinr = SINR_MAX``. Otherwise
  ``sinr = fmul(fmul(mu, mu), recip(den))`` and, if that exceeds ``SINR_MAX`` or is NaN,
  ``SINR_MAX``. Saturation sets the record flag SINR_SAT. ``SINR_MAX`` is 2^20 (0x49800000).
* The filter row norm is ``v = fmul(fmul(d, d), t1)``. If ``v`` is positive and finite with
  biased exponent ``Ev``, the filter exponent is ``g = -(floor((Ev - 127) / 2) + 1)`` (floor
  division). Otherwise ``g = 0``.
* A singular group has ``d = 0``, ``sinr = 0`` and ``g = 0`` for every layer, and sets neither
  LAYER_FLOOR, SINR_SAT nor a floor mask bit.

Filter coefficients
~~~~~~~~~~~~~~~~~~~

``B'[k][j] = cscale(B[k][j], d_k)``. For row ``k``, ``emax`` is the largest biased exponent of
all real and imaginary parts of the row (after flushing). If ``emax = 0`` (an all-zero row) then
``e_k = 0``, otherwise ``e_k = 126 - emax``. The 16-bit coefficient is ``B'q[k][j] =
f2fix(B'[k][j], e_k + 15)`` for each part.

The filter row shift is ``sh_k = 15 + e_k - g_k``. It is clamped to the range [-16, 63].

Filter formation
~~~~~~~~~~~~~~~~

``wacc[k][a] = sum over l of B'q[k][l] * conj(h_int[a][l])`` (exact, 48 bits), and the stored
16-bit weight is ``W[k][a] = round_half_up(wacc[k][a], sh_k)`` with saturation.

Detection and output
~~~~~~~~~~~~~~~~~~~~

``xacc[k][e] = sum over a of W[k][a] * y_int[a][e]`` (exact, 48 bits) for every resource element
``e`` of the group. The output shift is ``r_k = 18 + g_k`` and ``x[k][e] =
round_half_up(xacc[k][e], r_k)`` with saturation (Q4.12). A singular group outputs zeros.

The record of a group carries ``sinr_k`` for ``k < L`` (zero for ``k >= L``), ``lambda`` and
the output shifts ``r_k``.

Downlink signal chain
---------------------

The downlink uses the stored channel ``h`` (N x L, Q1.15 integers ``h_int``) of the uplink
layout. The channel that the users see is taken as ``H^H`` (L x N): user ``i`` receives ``sum over
a of conj(h[a][i]) * z[a]``. A driver whose reciprocal channel estimate is ``h[a][i]`` itself
stores its conjugate. The precoder ``W`` (N x L) is ``H B diag(c)``, so ``H^H W = G B diag(c)``,
which is diagonal for ZF. Every column of ``W`` has unit norm, so each layer is sent with the
power of its symbols ``s``.

The column scale ``c_j`` is measured on the precoder itself. A first filter pass (the norm pass)
forms ``H B`` in the array and the drain sums the squared magnitudes of each column. The scale is
then folded into the coefficients of a second filter pass (the write pass), whose drain writes
``W`` in Q1.15. Let ``rho`` be the binary32 regularization of the descriptor and ``s_int`` the
layer symbols (Q1.15 integers).

Gram, loading and inversion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Gram matrix, the loading, the pivot reference and the Gauss-Jordan inversion follow the
uplink rules above for every L up to 16, with ``lambda0 = 0`` for ZF and ``lambda0 = rho`` for
RZF (a subnormal ``rho`` counts as a zero of its sign). The retry loading, REF_FLOOR, the retry
and the singular group are unchanged, and ``B`` denotes the inverse that the engine delivers (a
zero matrix for a singular group).

Norm coefficients
~~~~~~~~~~~~~~~~~

For row ``j`` of ``B``, ``emax0_j`` is the largest biased exponent of all real and imaginary
parts of the row (after flushing). ``e0_j = 0`` if ``emax0_j = 0``, otherwise ``e0_j = 126 -
emax0_j``, and ``Bq0[j][l] = f2fix(B[j][l], e0_j + 15)`` for each part. These are the uplink
coefficients with ``d_j = 1``.

The column scale receives the norm exponent as an 8-bit signed field, ``e0c_j = max(e0_j, -128)``.
Only a row with an infinite or NaN part reaches the clamp (``emax0_j = 255`` gives ``e0_j = -129``
and ``e0c_j = -128``), and its coefficients still take ``e0_j``. The column scale of such a row is
therefore formed with ``pow2(30 + e0c_j) = 2^-98``, twice the ``2^-99`` that ``e0_j`` would give.
This is the specified result. The row is not finite, so neither scale is the inverse norm of its
column.

Norm pass
~~~~~~~~~

``pacc0[a][j] = sum over l of h_int[a][l] * conj(Bq0[j][l])`` (exact, 48 bits), which is ``H B``
scaled by ``2^(30 + e0_j)`` in column ``j``.

The drain treats the values of one plane ``p`` and one layer ``j`` as a word: the ``2A`` real and
imaginary parts of ``pacc0[a][j]`` for the ``A`` antennas ``a`` of the plane. For a part ``v``,
``n(v)`` is the smallest ``n >= 0`` with ``-2^n <= v < 2^n``. With ``m`` the largest ``n(v)`` of
the word, the word exponent is ``x[p][j] = max(0, m - 15)``. Every part is rounded as ``u =
round_half_up(v, x[p][j])`` with saturation to 16 bits, and the word energy is the exact integer

``E[p][j] = sum over the A antennas of (u_re * u_re + u_im * u_im)`` (below 2^36).

Column scale
~~~~~~~~~~~~

For every layer ``j < L``:

* ``t_p = fix2f(E[p][j], -2 * x[p][j])`` for ``p = 0 .. P-1`` (exact scaling by ``2^(2x)``,
  always finite).
* ``en_j`` starts at +0, and ``en_j = fadd(en_j, t_p)`` for ``p = 0 .. P-1`` in order.
* If the group is singular, ``c_j = 0`` and no layer flag is set.
* Otherwise, if ``en_j <= fmul(dmax, 2^42)`` (binary32 compare, ``dmax`` of the loading rules),
  ``c_j = 0`` and the layer is floored (record flag LAYER_FLOOR and bit ``j`` of the floor mask).
  This includes ``en_j = 0``.
* Otherwise ``c_j = fmul(rsqrt(en_j), pow2(30 + e0c_j))``, where ``pow2(k)`` is the binary32 value
  ``2^k`` for ``-126 <= k <= 127``, +0 below and +inf above. If ``c_j`` is zero or infinite, the
  layer is floored as above and ``c_j = 0``.

``c_j`` is the inverse norm of column ``j`` of ``H B``, with ``B`` quantized as ``Bq0``.

Filter coefficients
~~~~~~~~~~~~~~~~~~~

``B'[j][l] = cscale(B[j][l], c_j)``. For row ``j``, ``emax1_j`` is the largest biased exponent
of the parts of row ``j`` of ``B'``, ``e1_j = 0`` if ``emax1_j = 0`` and ``126 - emax1_j``
otherwise, and ``Bq1[j][l] = f2fix(B'[j][l], e1_j + 15)``. The filter shift of layer ``j`` is
``sh_j = 15 + e1_j``, clamped to [-16, 63]. A singular group has ``Bq1 = 0`` and ``sh_j = 15``.

Write pass
~~~~~~~~~~

``pacc1[a][j] = sum over l of h_int[a][l] * conj(Bq1[j][l])`` (exact, 48 bits), and the stored
weight is ``Wq[a][j] = round_half_up(pacc1[a][j], sh_j)`` with saturation (Q1.15). A unit-norm
column cannot exceed 1 in magnitude, so a part saturates only when one antenna carries nearly the
whole column.

Precoding and output
~~~~~~~~~~~~~~~~~~~~

``zacc[a][e] = sum over j < L of Wq[a][j] * s_int[j][e]`` (exact, 48 bits) for every antenna
``a`` and resource element ``e`` of the group. The output shift is 15 for every antenna and
layer: ``z[a][e] = round_half_up(zacc[a][e], 15)`` with saturation (Q1.15). Padding layers of
``s`` (``j >= L``) are never used. A singular group, and every floored layer, contributes zeros,
so a singular group outputs ``z = 0``.

Because ``W`` has unit-norm columns, ``z`` carries the total power of ``s`` spread over the N
antennas. Headroom against saturation of ``z`` is set by the amplitude of ``s``.

Record
~~~~~~

The record of a downlink group carries ``lambda``, the flags RETRIED, SINGULAR, REF_FLOOR,
LAYER_FLOOR and RETRY_DENIED with the floor mask, the filter shifts ``sh_j`` and the column scales
``c_j`` for ``j < L`` (zero for ``j >= L``). SINR_SAT is never set in the downlink.

Accuracy
~~~~~~~~

The column energy is a sum of non-negative terms taken from the precoder values, so it cannot
cancel. Each word keeps at least 15 significant bits in its largest part, and ``en_j`` adds at
most four terms, so ``c_j`` is within about 2^-14 of the inverse norm of the column formed with
``Bq0``. The difference ``B_jj - lambda s_j`` is never formed.

The written column is formed with ``Bq1``, whose rounding differs from that of ``Bq0``. Where two
users are nearly identical, the large coefficients of ``B`` cancel inside the exact integer
accumulators, and the part of a row that reaches the antennas is only a few hundred coefficient
LSBs. The two roundings then give the written column a power that differs from 1. For two
identical users after a retry with ``RETRY_LOAD`` = 2^-7 that part is 128 to 256 LSBs, and the
column power stays within 0.1 dB of 1.

``en_j / dmax`` measures that part directly, because a useful part of ``K`` coefficient LSBs
gives ``en_j`` of about ``K^2 * 2^30 * dmax``. The floor at ``2^42 * dmax`` mutes a column whose
useful part is below about 64 LSBs. Without it, a small RZF regularization with
nearly identical users passes the pivot test and sends the column several dB off unit power with
no flag. The floor also mutes a layer whose channel energy is about 50 dB or more below the
strongest layer of its group.
