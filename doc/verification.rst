Verification
============

Expected values come from a transaction-level reference model that was written from the interface
and numerics chapters without reference to the RTL. Where the RTL and the model disagree, those
chapters decide which one is fixed.

Reference model
---------------

The model is plain C99 in ``dv/model``. It is linked into the top-level testbench over DPI-C and
built as a shared library for the Python scripts. It runs one descriptor at a time: it reads the
descriptor and the inputs through a byte-read callback and writes, through a byte-write callback,
every byte the block writes for that job (layer outputs with their padding layers, group records
and the status word). Bytes the block must not write are never passed to the callback, so a
testbench can compare the complete write footprint and not only the values.

The model implements the field checks with their cause bits, admission with the slot sums, the
group loop with a partial last group, and the uplink signal chain of the numerics chapter bit for
bit. The admission sums are the only state kept between calls, and ``sq_model_reset`` clears them
on a block reset.

The following are left to the testbench: bus transactions and their order, bus errors and the
BUS_ERROR and ABORTED records, abort, the register file, the ring pointers and interrupts.
Downlink jobs are field-checked and costed, but an accepted downlink job is not modelled yet
(the downlink numerics are not specified), so ``sq_model_run_job`` writes nothing for it and
returns -1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Use
   * - ``sq_model_run_job``
     - Runs one descriptor against a memory image and returns the status word, group count, OR of
       the record flags and the admission cost.
   * - ``sq_model_reset``
     - Clears the admission sums, as ``i_rst_n`` does.
   * - ``sq_model_cost``
     - Array and inversion cycles of a job from its fields, without touching the sums.
   * - ``sq_model_ul_filter``
     - One uplink group from its channel to the 16-bit filter ``W``, the shifts and the record
       values.
   * - ``sq_model_ul_detect``, ``sq_model_ul_record``
     - Detection of one resource element and the 128-byte record of one group.
   * - ``sq_model_stub_record``
     - The record of a group that did not run (BUS_ERROR or ABORTED).
   * - ``sq_model_gj``
     - The Gauss-Jordan inversion alone, for the unit testbench of the engine.
   * - ``sq_fadd``, ``sq_fsub``, ``sq_fmul``, ``sq_recip``, ``sq_rsqrt``, ``sq_fix2f``,
       ``sq_f2fix``
     - The binary32 operators on bit patterns.

Binary32 arithmetic
~~~~~~~~~~~~~~~~~~~

Each operator flushes subnormal inputs, computes the result in double precision, and then applies
the rules of the numerics chapter to the double result. A product of two binary32 values is exact
in double precision, and so is every sum whose magnitude is below 2^-126, so the tininess test on
the double result is the test on the exact result. For larger sums the rounding through double
precision cannot differ from a single rounding, because 53 >= 2 * 24 + 2. The host's
flush-to-zero modes are not used. The model refuses to compile where ``FLT_EVAL_METHOD`` is not 0,
because excess precision would break this argument. The seed tables of ``recip`` and ``rsqrt``
are computed from their formulas in integer arithmetic.

Self-checks
~~~~~~~~~~~

``make -C dv/model test`` builds the libraries under ``build/model`` and runs every suite below
in about 20 seconds. Each suite and the whole run end with a line ``N passed, N failed``, and the
command fails on any failure, on a crash and on a suite that prints no such line.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Suite
     - Content
     - Checks
   * - jobs (C)
     - Every field check alone and combined, negative and subnormal noise, the cost formula at the
       budget boundaries, admission at exactly 90% and one cycle over, slot sums across INVALID
       and REFUSED jobs, the complete write footprint of a job with planes, padding layers and a
       partial last group, the record layout, job outputs against the group functions, the
       record of a group that did not run, and a full uplink slot (64 x 8, 273 groups, 12
       symbols, in about 0.3 seconds).
     - 66
   * - binary32 (Python)
     - ``fadd``, ``fsub`` and ``fmul`` against softfloatpy with tininess before rounding on
       40,000 random operand pairs per operator (cancellation, tininess and overflow boundaries)
       and all pairs of 28 special values; ``recip`` and ``rsqrt`` and both seed tables against a
       second rendering of their recipes on softfloatpy; ``fix2f``, ``f2fix`` and the fixed-point
       rounding against exact rational arithmetic.
     - about 204,000
   * - Gauss-Jordan (Python)
     - Residual of the inverse for n = 1 to 16 (see Accuracy), bit-exact agreement with a second
       rendering of the recipe on softfloatpy for Hermitian and general matrices, and the zero
       result of a failed pivot.
     - 65
   * - numerics (Python)
     - All-zero channel under ZF (REF_FLOOR and SINGULAR) and MMSE (every layer floored), two
       identical user columns under ZF at two levels 30 dB apart (RETRIED, SINR within 0.01 dB of
       double precision with the same loading), the same without retry loading (SINGULAR), MMSE
       with sigma^2 = 0 (SINR_SAT), one layer, 8 x 8 ZF at condition number 100, and Rayleigh
       channels 30 dB below the nominal level (never flagged).
     - 15
   * - group rendering (Python)
     - One uplink group from channel to ``W``, flags, loading, floor mask, shifts and record SINR,
       compared bit for bit with a second rendering of the numerics chapter on softfloatpy, over
       40 random groups (8 to 64 antennas, 1 to 8 layers, both modes, channel levels from 2^-11
       to 2^-1.5) and the retry, singular, reference-floor, layer-floor and saturation paths.
     - 47
   * - SINR accuracy (Python)
     - ``dv/scripts/sinr_accuracy.py`` at its defaults (see Accuracy), one check per layer and
       draw.
     - 16,000
   * - committed cases (Python)
     - Every committed case file is run through the model, and its status words must match.
     - 8

Two outcomes differ from what a first reading might suggest. Two identical user columns under ZF
are retried and then invert successfully, because the retry loading of 2^-7 of the largest
diagonal makes the matrix regular. SINGULAR follows only when RETRY_LOAD is 0. A downlink
64 x 16 job over 273 resource blocks at G = 2 and S = 11 costs 166,080 array cycles, above the
165,888 allowed at the reset slot length, so it is refused.

Committed test cases
~~~~~~~~~~~~~~~~~~~~

``dv/scripts/gen_cases.py`` writes the top-level cases into ``dv/tests/cases/top`` from a fixed
seed, and ``dv/scripts/gen_cases.py --check`` reruns the committed files through the model. A case
file is text with one record per line, in this order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line
     - Meaning
   * - ``sq-case 1 <name>``
     - Format version and case name.
   * - ``regs <slot_len> <pivot_thresh> <retry_load> <mmse_floor> <ref_floor>``
     - Register values (hexadecimal) to program before the first job.
   * - ``mem <address> <bytes>``
     - Memory contents: a 16-digit hexadecimal address and up to 64 bytes as hexadecimal pairs,
       lowest address first. Bytes not listed are 0.
   * - ``desc <bytes>``
     - One 64-byte descriptor, to be posted in file order into the next ring entry.
   * - ``status <word>``
     - The status word that the model writes for the descriptor above it.

All case data lies between 0x2_0000_0000 and 0x2_ffff_ffff, so the ring and every other
testbench buffer must be placed outside that range. Output and record regions are named by the
descriptors. Jobs within one file run in order and share the admission sums, starting from a
block reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``ul_condition``
     - MMSE 16 x 4 and ZF 32 x 8 groups with Gram condition numbers from 1 to 100, built through
       the SVD.
   * - ``ul_identical_columns``
     - ZF 32 x 4, two groups with identical user columns at levels 30 dB apart, then a normal
       group.
   * - ``ul_all_zero``
     - The same three channels (the middle one all zero) under ZF and under MMSE.
   * - ``ul_square_8x8_zf``
     - 8 antennas and 8 layers under ZF, condition numbers 10 and 100.
   * - ``ul_layers_1``
     - 64 antennas, one layer, G = 2 with a partial last group.
   * - ``ul_mmse_sigma2_zero``
     - 64 x 8 MMSE with sigma^2 = 0.
   * - ``ul_planes_partial_group``
     - 64 x 6 (two padding layers), G = 4 over resource blocks 268 to 272, so the second
       group holds only block 272.
   * - ``descriptors``
     - One descriptor per field check, a misaligned output address, then 100 equal jobs in one
       slot at a slot length of 2,000 cycles (90 accepted, 10 refused) and one job in the next
       slot.

Accuracy
--------

Gauss-Jordan inversion
~~~~~~~~~~~~~~~~~~~~~~

The Gram matrices are Hermitian positive definite, built through the SVD from a random unitary
matrix and singular values spread log-uniformly between 1 and the condition number, which is drawn
uniformly from 1 to 100. The scale is drawn log-uniformly from 2^-12 to 2^6. The matrices are
rounded to binary32, the threshold is PIVOT_THRESH at its reset value times the square of the
largest diagonal element, and the error is measured against the double-precision inverse of the
rounded matrix. The table gives 200 matrices per size (``python3 dv/model/test/test_gj.py``,
seed 7). The mean error and the mean square error are normalized to the RMS value of the
reference inverse. No pivot failed.

.. list-table::
   :header-rows: 1

   * - n
     - Worst ||XG - I||_F / sqrt(n)
     - Mean error
     - Mean square error
   * - 1
     - 1.4e-7 (2^-22.8)
     - 4.9e-8
     - 3.6e-15
   * - 2
     - 4.7e-6 (2^-17.7)
     - 5.1e-7
     - 6.8e-13
   * - 4
     - 5.5e-6 (2^-17.5)
     - 4.4e-7
     - 4.3e-13
   * - 8
     - 3.9e-6 (2^-18.0)
     - 3.4e-7
     - 2.7e-13
   * - 12
     - 4.4e-6 (2^-17.8)
     - 3.5e-7
     - 2.4e-13
   * - 16
     - 3.6e-6 (2^-18.1)
     - 3.5e-7
     - 2.5e-13

Every size from 1 to 16 stays below 5.5e-6 (2^-17.5), far inside the 2^-12 target. The error does
not grow with n in this range.

Post-detection SINR
~~~~~~~~~~~~~~~~~~~

``dv/scripts/sinr_accuracy.py`` draws i.i.d. CN(0, 1) channels for 64 antennas and 8 layers,
scales them to a given RMS level per coefficient and rounds them to Q1.15. The noise variance is
set for an SNR of 30 dB per layer and antenna (sigma^2 is the channel power per coefficient times
10^-3). The model forms the uplink MMSE filter of each draw, and the SINR of layer ``k`` is
computed from that 16-bit filter ``W`` (scaled back by ``2^-(15 + g_k)``) applied to the unrounded
double-precision channel, as ``|w_k h_k|^2 / (sum over j != k of |w_k h_j|^2 + sigma^2
||w_k||^2)``. The reference is the double-precision MMSE SINR ``1 / (sigma^2 [(H^H H + sigma^2
I)^-1]_kk) - 1`` of the same channel. Every layer more than 0.1 dB off is printed with its draw
and seed. Options are ``--draws`` (1,000 by default), ``--seed`` and ``--levels`` (log2 of the RMS
level).

Results of ``python3 dv/scripts/sinr_accuracy.py`` (1,000 draws per level, seed 2024, under
4 seconds):

.. list-table::
   :header-rows: 1

   * - Channel RMS
     - Mean deviation
     - Worst deviation
     - Layers beyond 0.1 dB
     - Record SINR, worst
   * - 2^-6
     - -0.021 dB
     - -0.064 dB
     - 0 of 8,000
     - -0.003 dB
   * - 2^-2
     - -0.002 dB
     - -0.009 dB
     - 0 of 8,000
     - -0.0002 dB

At 2^-6, the level at which rounding every filter row at one fixed position was expected to lose
1 to 3 dB, the per-row exponent ``g_k`` keeps the loss below 0.07 dB. No group was flagged and no
coefficient was clipped.

Below about 2^-6.5 the requirement is missed, and the misses come from the Q1.15 rounding of the
channel at the input rather than from the block's arithmetic. A double-precision MMSE filter
formed from the same rounded channel loses as much as the block does. The block's own loss
relative to that filter stays below 0.1 dB. Results with ``--levels=-7,-8,-9`` (1,000 draws):

.. list-table::
   :header-rows: 1

   * - Channel RMS
     - Mean deviation
     - Worst deviation
     - Worst loss of the rounded-channel filter
     - Layers beyond 0.1 dB
   * - 2^-7
     - -0.08 dB
     - -0.24 dB
     - -0.24 dB
     - 1,657 of 8,000
   * - 2^-8
     - -0.30 dB
     - -0.76 dB
     - -0.76 dB
     - 7,929 of 8,000
   * - 2^-9
     - -1.07 dB
     - -3.08 dB
     - -3.05 dB
     - 8,000 of 8,000
