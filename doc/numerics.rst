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
* ``fmul(0, inf)`` is NaN; ``inf - inf`` is NaN; other infinite cases follow IEEE 754.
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

where entry ``i`` is ``round(131072 / (257 + 2i)) - 256`` (round half up; the result lies in
0 to 254). Two Newton-Raphson steps follow, each ``e = fsub(2, fmul(|x|, xi)); x(i+1) =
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
-G_iji)``); the imaginary part of a diagonal element is zero.

Loading
~~~~~~~

* ``dmax`` is the largest ``G_ii`` (binary32 compare; all are non-negative).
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
gives ``B = 0`` and the record flag SINGULAR. A group at the reference floor is not retried.

Factors
~~~~~~~

For every layer ``k`` (row ``k`` of ``B``, ``Bkk`` its real diagonal value):

* ``s_k``: four partial sums ``p[0..3]`` start at +0; for ``j = 0 .. n-1`` in order, ``p[j mod 4]
  = fadd(p[j mod 4], mag2(B[k][j]))``; ``s_k = fadd(fadd(p0, p1), fadd(p2, p3))``.
* ``mu = fsub(1, fmul(lambda, Bkk))``.
* ``t1 = fsub(Bkk, fmul(lambda, s_k))``.
* ``den = fadd(fmul(sigma2, t1), fmul(fmul(lambda, lambda), fsub(s_k, fmul(Bkk, Bkk))))``.
* If ``mu <= MMSE_FLOOR`` (binary32 compare, any sign, NaN counts as below): ``d = 0``,
  ``sinr = 0``, the layer is flagged (record flag LAYER_FLOOR and the layer's bit in the floor
  mask).
* Otherwise ``d = recip(mu)``. If ``den <= 0`` or ``den`` is NaN, ``sinr = SINR_MAX``; otherwise
  ``sinr = fmul(fmul(mu, mu), recip(den))`` and, if that exceeds ``SINR_MAX`` or is NaN,
  ``SINR_MAX``. Saturation sets the record flag SINR_SAT. ``SINR_MAX`` is 2^20 (0x49800000).
* The filter row norm is ``v = fmul(fmul(d, d), t1)``. If ``v`` is positive and finite with
  biased exponent ``Ev``, the filter exponent is ``g = -(floor((Ev - 127) / 2) + 1)`` (floor
  division); otherwise ``g = 0``.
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

The downlink chain is not built yet. Two rules are fixed ahead of it. The column scale ``c_j``
will be taken from the norm of precoder column ``j`` as it leaves the wide filter accumulators at
the drain, not from ``B_jj - lambda s_j``, because that difference cancels in binary32 once
``lambda s_j`` is close to ``B_jj`` (two nearly identical users after a retry, or a strong RZF
regularization). The retry loading is ``RETRY_LOAD`` times the largest Gram diagonal, as in the
uplink, so that the loaded matrix keeps its relative precision at every channel level.
