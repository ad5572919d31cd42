Conversion unit
===============

``sq_cvt`` sits on both sides of the Gauss-Jordan engine. Its loading path turns each Gram matrix
drained from the array into a loaded binary32 matrix for ``sq_gj``. Its coefficient path turns the
second read-out of each inverse, with the per-layer factors of ``sq_post``, into the 16-bit filter
coefficients and drain shifts that the array uses for filter formation. The two paths share no
state. Every value follows the numerics chapter (sections Gram, Loading, Filter coefficients and
Conversions) bit for bit.

``sq_cvt`` contains ``sq_cvt_load`` and ``sq_cvt_coef``. The converters ``sq_cvt_fix2f`` and
``sq_cvt_f2fix`` and the queue ``sq_fifo`` are its building blocks. ``sq_post`` and the W queues of
``sq_dma`` use the same queue. Its pointers wrap at a power of two, so an elaboration check stops
the build unless ``DEPTH`` is a power of two of at least 2.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_job``, ``i_cfg``
     - in
     - ``job_t``, ``cfg_t``
     - Running job (epoch, mode, layer count, noise) and the PIVOT_THRESH, RETRY_LOAD and
       REF_FLOOR registers.
   * - ``i_term``
     - in
     - 1
     - Termination. While it is high every input is dropped and every queue is emptied.
   * - ``i_gram_valid``, ``i_gram``
     - in
     - ``gram_row_t``
     - Gram drain, one row per cycle. There is no ready, so a row is taken in the cycle it is
       valid. Rows of another epoch are dropped.
   * - ``o_mat_valid``, ``o_mat``, ``i_mat_ready``
     - out
     - ``gj_mat_t``
     - Matrix header to ``sq_gj``.
   * - ``o_elem_valid``, ``o_elem``, ``i_elem_ready``
     - out
     - ``gj_elem_t``
     - The ``n * n`` elements of the matrix in row-major order, ``last`` on the final one.
   * - ``i_rd_valid``, ``i_rd``, ``o_rd_ready``
     - in
     - ``gj_rd_t``
     - Second read-out of the inverse, row-major.
   * - ``i_fac_valid``, ``i_fac``, ``o_fac_ready``
     - in
     - ``factor_t``
     - Bias factor ``d_k`` and filter exponent ``g_k`` of each layer, in row order.
   * - ``o_coef_valid``, ``o_coef``, ``i_coef_ready``
     - out
     - ``coef_t``
     - Coefficients to the array, one element per beat in row-major order, with the row shift
       ``sh_k``.
   * - ``o_coef_done_valid``, ``o_coef_done_group``
     - out
     - 1, 9
     - One-cycle pulse one cycle after the last coefficient of a group is taken.
   * - ``o_fpu_req_valid``, ``o_fpu_req``, ``i_fpu_req_ready``, ``i_fpu_rsp``
     - both
     - ``fpu_req_t``, ``fpu_rsp_t``
     - Client 0 of ``sq_fpu``, used by the header engine.
   * - ``o_idle``
     - out
     - 1
     - Nothing is buffered, converted or waiting on an operator response.

All handshakes follow the usual rule: a transfer takes place in a cycle where valid and ready are
both high, and a valid output holds its value until it is taken. Complex values carry the real
part in the low half (bits 47:0 of a Gram accumulator, bits 31:0 of a binary32 pair, bits 15:0 of
a coefficient).

Loading path
------------

Raw storage
~~~~~~~~~~~

A Gram row is written unconverted into eight bank pairs (``sq_ram_1r1w``, 64 words of 192 bits,
two 96-bit elements per word). Only the strict upper triangle is read back, because the diagonal
is converted on arrival. The rows are folded so that a 16 x 16 matrix takes eight words:

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Row ``r``
     - Word
     - Columns written
   * - 0 to 7
     - ``r``
     - From ``r`` (even ``r``) or ``r + 1`` (odd ``r``) to 15, column ``c`` at position ``c``
   * - 9, 11, 13
     - ``14 - r``
     - From ``r + 1`` to 15, column ``c`` at position ``15 - c``
   * - 8, 10, 12, 14
     - 7, 6, 4, 2
     - From ``r`` to 15, column ``c`` at position ``15 - c``
   * - 15
     - none
     - none

Positions ``2k`` and ``2k + 1`` form bank pair ``k``. Every row writes whole bank pairs, and the
two rows that share a word use disjoint pairs, so a write never overwrites the other row's
elements. The raw diagonal that an even row carries is never read. The word address is the matrix
slot and the folded row, so a matrix stays in place until it has been streamed out.

The store holds a matrix for each of the eight matrix slots. The scheduler issues a Gram as soon
as a matrix slot is free and the group's channel has landed, so up to eight matrices can wait for
the streamer, which needs ``L * L`` cycles for each while a Gram pass at N = 8 lasts ``L``
cycles. Because a Gram is only issued into a free slot, the storage can never overflow and the
drain needs no ready.

The diagonal element of each row is converted on arrival by its own ``fix2f``. The result goes
into a 128-word diagonal memory and into a running maximum, ``dmax``, which takes a new value
only when it is larger as a binary32 value (subnormals as zero, a NaN never larger), as in the
numerics chapter (Loading). The last row of a matrix
pushes the slot, group, epoch, retry flag and ``dmax`` into an eight-entry matrix queue.

Header engine
~~~~~~~~~~~~~

The header engine takes one matrix at a time from the queue and works out its loading through
the operator port. The operations run in this order, each waiting for the result it needs:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Operations
   * - Retry loading (retry only)
     - ``fmul(RETRY_LOAD, dmax)``, then ``fadd(lambda0, product)``
   * - Loaded diagonal
     - ``fadd(G_ii, lambda)`` for every row, issued back to back, tag = row
   * - Reference
     - ``fmul(ref, ref)``, then ``fmul(PIVOT_THRESH, ref2)``

``lambda0`` is the flushed noise for MMSE and +0 for ZF. The loaded diagonal is written into a
second 128-word memory and compared into ``ref`` as the results return, row 0 first, with the same
binary32 compare as ``dmax``. A negative RETRY_LOAD can make loaded diagonal elements negative,
and the largest of them by value, not by bit pattern, becomes ``ref``. The header then holds:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``tag``
     - Group index modulo 256.
   * - ``dim``
     - Layer count of the job.
   * - ``singular``, ``ref_floor``
     - Both set when ``ref <= REF_FLOOR`` (binary32 compare).
   * - ``thresh``, ``lambda``
     - ``fmul(PIVOT_THRESH, ref2)`` and the loading applied.

In the unit testbench (suite ``cvt`` of ``make test``) the header of an 8 x 8 matrix is ready 37 to 47 cycles after its last Gram
row when nothing else holds it up, with the other client of the operator port active. It is worked
out while the previous matrix is being streamed, which takes 64 cycles.

Element streamer
~~~~~~~~~~~~~~~~

The streamer presents the header and, once it is taken, reads one element per cycle. An element
below the diagonal reads its mirror above the diagonal, at the word and position of the fold. The
real and imaginary accumulators go through two ``fix2f`` converters. The imaginary part of a
mirrored element has its sign bit inverted, so a zero imaginary part becomes -0 below the diagonal.
A diagonal element is replaced by the loaded diagonal with an imaginary part of +0. Results enter an
eight-entry output queue, and a read is issued only when the queue has room for every read in
flight. The next header is presented after the last element of the current matrix has been taken.

A group at the reference floor is still streamed in full, so ``sq_gj`` sees the same sequence for
every matrix.

Coefficient path
----------------

Factors enter a 32-entry queue, enough for two 16-layer groups or four 8-layer groups. A counter
of complete groups (factors up to ``last``) gates the read-out: a beat of the second read-out is
taken only when at least one complete group is queued and the head factor is visible. The head
factor belongs to the row being read, and it is released with the row's last element.

Each element is scaled by two ``sq_fp_mul`` instances, ``cscale(B, d_k)``. A singular group
(``singular`` on the read-out) gives zero elements whatever the factor. After the multipliers the
largest biased exponent of the row's parts gives ``e_k = 126 - emax`` (0 for an all-zero row) and
the row shift ``sh_k = clamp(15 + e_k - g_k, -16, 63)``. Scaled elements wait in a 32-entry queue
and the row's exponent and shift in a row queue, because no element of a row can be converted
before the row's last element is known. Two ``f2fix`` converters with shift ``e_k + 15`` then fill
an eight-entry output queue.

The path takes one element per cycle. The last coefficient of an 8 x 8 group leaves 17 cycles
after its last read-out beat when the array takes every coefficient at once (suite ``cvt`` of
``make test``).

Converters
----------

.. list-table::
   :header-rows: 1
   :widths: 18 27 27 28

   * - Module
     - Stage 1
     - Stage 2
     - Stage 3
   * - ``sq_cvt_fix2f``
     - Sign and magnitude (48-bit negate)
     - Leading-zero count and normalizing shift
     - Round to nearest even on guard and sticky bits, exponent, pack
   * - ``sq_cvt_f2fix``
     - Decode, bit position ``E - 150 + s``, class, signed mantissa
     - Add half of the dropped weight, arithmetic shift
     - Saturate to 16 bits

``sq_cvt_fix2f`` takes ``IN_W``-bit values with ``FRAC`` fraction bits (48 and 30 here), a range
for which no result is subnormal or infinite. An elaboration check rejects other ranges.
``sq_cvt_f2fix`` treats zero and NaN as 0, infinity and any position at or above bit 0 as
saturation, and a position below -24 as 0. Both carry a metadata word beside the value.

Termination
-----------

``i_term`` clears every queue and state machine in the cycle it is seen, and the unit drops all
inputs while it stays high. Operations already in the converters and the scale multipliers run to
their outputs, where the queues drop them, so a termination clears none of their valid bits. The
header engine counts operator requests in flight, at most one per row of the matrix in its
diagonal pass, and ignores their late responses. The element path counts reads from the streamer
to the output of the element converters, and the coefficient path counts read-out beats to the
output of the scale multipliers and queued elements to the output of the ``f2fix`` converters.
A termination clears none of these counts, and ``o_idle`` stays low until they are all zero, the
diagonal converter is empty and every queue is empty. The pipelines empty within three cycles of
the termination. ``i_term`` must stay high until ``o_idle`` is high, because a late response or
conversion would otherwise reach the next matrix.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``mat_stable``, ``elem_stable``, ``coef_stable``, ``fpu_stable``
     - A valid output that is not taken keeps its value.
   * - ``gram_dim``
     - A Gram row lies inside the job's matrix and ``last`` marks row ``L - 1``.
   * - ``mat_queue_space``
     - No more matrices wait than there are slots.
   * - ``response_expected``
     - An operator response arrives only while a request is outstanding.
   * - ``responses_back_before_release``
     - ``i_term`` never falls while an operator request is outstanding.
   * - ``outstanding_bounded``
     - No more operator requests are in flight than the 16 rows of a matrix.
   * - ``diag_busy_in_step``
     - The idle tracker of the diagonal converter (``CVT_FIX2F_LAT - 1`` stages) runs in step with
       the converter's output.
   * - ``no_result_when_idle``
     - No converter or scale multiplier has a result while ``o_idle`` is high.
   * - ``inflight_bounded``
     - The in-flight counts of the element, scale and ``f2fix`` paths stay within the queue room
       they reserve (the scale count within ``FP_MUL_LAT``).
   * - ``factor_matches_row``
     - A read-out beat is taken only with the factor of its own group and row.
   * - ``coef_done_after_last``
     - The done pulse follows the last coefficient of its group.
   * - ``no_overflow``, ``no_underflow`` (queue)
     - No push into a full queue and no pop from an empty one.

Verification
------------

The unit testbench ``dv/cvt/tb_cvt.sv`` runs ``sq_cvt`` with the real ``sq_fpu``. Expected values
come from the reference model's binary32 operators over DPI (``sq_fix2f``, ``sq_fadd``,
``sq_fmul``, ``sq_f2fix``). Gram matrices come from random channels of 8 to 64 antennas at random
levels, all-zero channels, channels with two identical columns and raw 48-bit accumulators, with
retries, random gaps or back-to-back drains of up to eight matrices, rows of another epoch and
random backpressure, while the other client of the operator port issues random requests. The
coefficient side uses random inverses with zeros and subnormals, zero
and infinite factors, singular groups and filter exponents from -64 to 63. Layer counts 1, 2, 3,
4, 5, 8 and 16, two terminations in mid-run and two resets in mid-traffic, each followed by a run
that starts in the first cycle after the reset, are covered. In every run the testbench checks
that ``o_idle`` stays low from the first Gram row of a matrix until its last element has been
taken, and two runs of isolated matrices with L = 1 and 2, without coefficient traffic, expose the
cycles right after a row. Run it with ``dv/cvt/run.sh``.

Downlink
--------

The loading path serves the downlink unchanged for L up to 16. ``lambda0`` is +0 for ZF and the
flushed regularization of the descriptor (the noise field of ``job_t``) for RZF, and the retry
loading, the reference and the floor are those of the uplink. With the last Gram row of every
matrix the unit sends ``dmax`` to ``sq_post`` for the column-scale floor.

The coefficient path converts each downlink inverse twice, because the engine sends both of its
read-outs to ``sq_cvt`` in a downlink job. The two read-outs of a group arrive one after the other,
so the unit tells them apart by order: the first read-out of a group is the norm load, the second
the write load. ``i_term`` and ``i_job_start`` reset that order to a norm load.

.. list-table::
   :header-rows: 1
   :widths: 16 24 30 30

   * - Load
     - Factor
     - Coefficients
     - Row shift in ``coef_t``
   * - Norm
     - None, taken as 1 (no wait on ``i_fac``)
     - ``Bq0 = f2fix(B, e0_j + 15)``
     - ``e0c_j = max(e0_j, -128)``
   * - Write
     - ``c_j`` from ``sq_post`` (``scale``), ``filter_exp`` 0
     - ``Bq1 = f2fix(cscale(B, c_j), e1_j + 15)``
     - ``sh_j = clamp(15 + e1_j, -16, 63)``

A norm load sends its elements through the scaling multipliers with a factor of 1. The product
has the bits that the numerics chapter asks for, because a multiplication by 1 flushes a subnormal
part to zero and turns a NaN into the canonical NaN, and neither changes the row exponent or the
16-bit result. A singular group gives zero coefficients, ``e0_j = 0`` and ``sh_j = 15``. The row
shift of a write load is the uplink shift with ``g_j = 0``, so the drain removes the row exponent
``e1_j`` and every column of ``W`` leaves the array in Q1.15.

``o_coef_done_valid`` pulses once per load, so a downlink group gives two pulses in group order.
For each row of a write load the unit also sends ``dl_shift_t`` (group, row, ``sh_j``) to
``sq_post`` for the record, in row order, with ``last`` on row ``L - 1``. It leaves one cycle
after the row's last element has passed the multipliers.

The write load of a group cannot start before ``sq_post`` has delivered its ``c_j``, which comes
after the norm pass in the array. The engine's read-out port stays on that group meanwhile, so
later inverses wait in their slots. The 32-entry factor queue holds the factors of two 16-layer
groups, which is more than one write load needs. A factor that arrives before the norm load of its
group stays queued, because the norm load does not pop the queue.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_job_start``
     - in
     - 1
     - Start of a job. Resets the read-out order to a norm load.
   * - ``o_dmax_valid``, ``o_dmax``
     - out
     - ``dl_dmax_t``
     - Matrix slot, group and ``dmax`` of every Gram matrix, one cycle after its last row has been
       converted, without ready. Sent in both directions.
   * - ``o_shift_valid``, ``o_shift``
     - out
     - ``dl_shift_t``
     - Filter shift ``sh_j`` of each row of a write load, without ready.

``dmax`` is sent per matrix slot rather than per group, so ``sq_post`` keeps it by slot. A slot is
held from its Gram until after the write load, which follows the column scale, so the value stays
in place for as long as the column scale needs it. The retry Gram of a group rewrites the same
slot with the same value.

Verification
~~~~~~~~~~~~

The unit testbench builds each downlink group from a random channel with the helper
``dv/cvt/tb_dl_group.c``. The helper forms the Gram, the loading, the inversion with the retry,
``Bq0``, the drain words, ``en_j``, ``Bq1`` and ``Wq`` from the numerics chapter and the model's
operators, and it fails the group unless ``e0c_j``, the word exponents, ``en_j``, ``c_j``, ``sh_j``,
the flags, ``lambda`` and ``Wq`` equal those of ``sq_model_dl_filter``. The testbench then drives
the group's Gram rows (twice after a retry), both read-outs and ``c_j``, and checks every header,
element, ``dmax``, coefficient, row shift, done pulse and filter shift. The downlink runs use the
Gram, factor and read-out drivers, the sinks, the run setup and the termination sequence of the
uplink runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - Content
   * - L = 1, 4, 8, 9, 16
     - ZF and RZF, N from 8 to 64, random backpressure and gaps, 10 to 14 groups each
   * - Group kinds
     - Random, all-zero (REF_FLOOR under ZF, a floored column under RZF), two identical users
       (retry), nearly identical users, and a last layer 72 dB down (floored by ``2^42 * dmax``)
   * - Singular after the retry
     - Two identical users with RETRY_LOAD = 0
   * - Infinite and NaN parts
     - L = 1, 4 and 16, every second group with a weak channel and an inverse with +inf in
       ``B[0][0].re`` and, where L allows, a NaN in ``B[1][0].re`` and -inf in ``B[2][0].im``,
       so that the norm row shift is clamped to -128. At least one such group must keep a
       nonzero ``c_0``.
   * - Termination
     - Between the norm and the write load of a group at L = 8 and 16, followed by a run without
       reset that must start with a norm load
