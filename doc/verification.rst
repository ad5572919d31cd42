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
group loop with a partial last group, and the uplink and downlink signal chains of the numerics
chapter bit for bit. An accepted downlink job writes its antenna samples ``z`` for every plane and
symbol, its records and its status word, with the same footprint rules as an uplink job. The
downlink chain is in ``sq_model_dl.c`` and reuses the Gauss-Jordan inversion and the binary32
operators of the uplink. The admission sums and RETRY_MAX are the only state kept between calls.
``sq_model_reset`` clears the sums and sets RETRY_MAX to its reset value of 8, as a block reset
does, and the testbench sets RETRY_MAX to the value each job is costed with before it runs the
job. The retry allowance is decided in the job's group loop, so the group functions below always
grant the retry.

The following are left to the testbench: bus transactions and their order, bus errors and the
BUS_ERROR and ABORTED records, abort, the register file, the ring pointers and interrupts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Use
   * - ``sq_model_run_job``
     - Runs one descriptor against a memory image and returns the status word, group count, OR of
       the record flags and the admission cost.
   * - ``sq_model_reset``
     - Clears the admission sums and sets RETRY_MAX to 8, as ``i_rst_n`` does.
   * - ``sq_model_set_retry_max``
     - RETRY_MAX for the jobs run or costed next (bits 8:0).
   * - ``sq_model_cost``
     - Array and inversion cycles of a job from its fields, including the retries that RETRY_MAX
       allows it, without touching the sums.
   * - ``sq_model_retry_cost``
     - Array and inversion cycles that admission charges for one retry of a group.
   * - ``sq_model_ul_filter``
     - One uplink group from its channel to the 16-bit filter ``W``, the shifts and the record
       values.
   * - ``sq_model_ul_detect``, ``sq_model_ul_record``
     - Detection of one resource element and the 128-byte record of one group.
   * - ``sq_model_dl_filter``
     - One downlink group from its channel through the norm pass, the column scale and the write
       pass to the Q1.15 precoder ``Wq``, with the flags, loading, shifts, column scales and the
       norm-pass exponents and energies.
   * - ``sq_model_dl_precode``, ``sq_model_dl_record``
     - Precoding of one resource element and the 128-byte record of one downlink group.
   * - ``sq_model_dl_group_cycles``
     - Array cycles of one downlink group at D = 16.
   * - ``sq_model_set_array_dim``, ``sq_model_dl_group_cost``
     - The array size D that admission costs for (16 unless set), and the admitted array cycles of
       one downlink group at that size, which the cost monitor uses.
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
in about 30 seconds. Each suite and the whole run end with a line ``N passed, N failed``, and the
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
       record of a group that did not run, a full uplink slot (64 x 8, 273 groups, 12
       symbols, in about 0.3 seconds), and the retry allowance: a ZF job of ten groups with five
       failing groups and an all-zero group, run with RETRY_MAX from 0 to 6, with the retried
       and denied groups, the status flags and the retry term of the cost for each value, the
       loading and zero outputs of a denied group, bits 8:0 of RETRY_MAX and its reset value.
     - 97
   * - downlink jobs (C)
     - The complete write footprint and values of downlink jobs against the group functions
       (32 x 5 RZF with two planes, five layer slots padded to eight and a partial last group,
       8 x 1 ZF with a partial last group, 64 x 16 ZF with an all-zero group, 16 x 3 RZF), the
       status word, the downlink record layout, the cost per group at L = 1, 4, 8, 12 and 16 and
       N = 8, admission at the boundaries of the downlink cost with and without the retry term,
       and a ZF job with three failing groups at RETRY_MAX 1 (one retried, two denied with zero
       outputs, one retry charged). At D = 4 the group cost of the 64 x 16 and 8 x 1 examples of
       the Downlink cost subsection and of 16 x 16 (full and partial group), 32 x 5, 8 x 8 and
       64 x 2 groups.
     - 38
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
   * - downlink (Python)
     - One downlink group from channel to ``Wq``, flags, loading, floor mask, shifts, column
       scales, norm exponents and energies, four precoded elements (one at full scale) and the
       record, compared bit for bit with a second rendering of the numerics chapter on
       softfloatpy over 40 random groups (8 to 64 antennas, 1 to 16 layers, ZF and RZF, channel
       levels from 2^-11 to 2^-1.5, layer levels up to 12 dB apart) and the retry, singular,
       reference-floor and layer-floor paths. Then the double-precision checks of the downlink
       precoder (see Downlink precoder below).
     - 304
   * - SINR accuracy (Python)
     - ``dv/scripts/sinr_accuracy.py`` at its defaults (see Accuracy), one check per layer and
       draw.
     - 16,000
   * - committed cases (Python)
     - Every committed case file is run through the model, and its status words must match.
     - 8

Two outcomes differ from what a first reading might suggest. Two identical user columns under ZF
are retried and then invert successfully, because the retry loading of 2^-7 of the largest
diagonal makes the matrix regular. SINGULAR follows only when RETRY_LOAD is 0.

Downlink precoder
~~~~~~~~~~~~~~~~~

The downlink suite (``python3 dv/model/test/test_dl.py``, run by ``make -C dv/model test``, seed
11, 200 draws per row) measures the model's precoder against NumPy in double precision. Channels
of 16, 32 or 64 antennas and 2 to 16 layers (1 to 16 for RZF) are built through the SVD with the
given Gram condition number and an RMS level drawn from 2^-11 to 2^-1.5, then rounded to Q1.15.

* ZF leakage is the power of the off-diagonal elements of a row of ``H^H W`` relative to its
  diagonal element, per user, with ``H`` the rounded channel and ``W = Wq / 2^15``.
* The RZF column error is ``||w_j - w_ref_j||^2`` in dB, where ``w_ref_j`` is column ``j`` of
  ``H (H^H H + rho I)^-1`` normalized to unit norm.

Every draw above -40 dB, and every flagged group, is printed. The checks hold the worst draw at
condition numbers up to 100 to -40 dB. Condition number 1,000 is measured and not checked.

.. list-table::
   :header-rows: 1

   * - Measure
     - Condition number
     - Median
     - Worst
   * - ZF leakage
     - 1
     - -83.5 dB
     - -78.1 dB
   * - ZF leakage
     - 10
     - -78.5 dB
     - -72.8 dB
   * - ZF leakage
     - 100
     - -65.8 dB
     - -57.4 dB
   * - ZF leakage
     - 1,000
     - -50.1 dB
     - -38.1 dB
   * - RZF column error
     - 1
     - -80.7 dB
     - -76.5 dB
   * - RZF column error
     - 10
     - -79.6 dB
     - -74.5 dB
   * - RZF column error
     - 100
     - -77.1 dB
     - -69.3 dB

No group in these rows was flagged. For two identical user columns under ZF (8 to 64 antennas, 2
to 16 layers, RMS level 2^-11 to 2^-1, 200 draws) every group was retried and none was floored.
The column power of ``Wq`` stays within 0.072 dB of 1 (the check allows 0.1 dB), and ``c_j`` is
within 0.043 dB of the inverse column norm of ``H (H^H H + lambda I)^-1`` computed in double
precision with the loading of the record. Four draws exceed 0.05 dB and are printed.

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
       slot at a slot length of 2,000 cycles (13 accepted, 87 refused) and one job in the next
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

Post-detection SINR on the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/sinr_rtl.py`` measures the same figure on the RTL. It draws the channels of
``sinr_accuracy.py`` (same seeds, 64 x 8, rms 2^-6 and 2^-2, sigma^2 for 30 dB SNR) and writes
them as a case file under the build folder, one draw per group of an uplink MMSE job (G = 1,
S = 6, up to 250 groups per job), with samples that let the block's filter be read back from
its outputs. The testbench runs the jobs through the RTL with the scoreboard on
(``+test=case_sinr_rtl``) and dumps every line the block wrote. The script reads the filter back
from the outputs and computes the SINR of every layer against the unrounded double-precision
channel as above. The reference is NumPy's double-precision MMSE SINR. Every layer more than
0.1 dB off is printed with its draw and seed, and the check fails on any miss, on a failed
simulation and on a missing output word.

``make sinr-rtl`` runs 1,000 draws per level. CI runs 20 draws per level as the test
``sinr_rtl`` of the top-level suite.

Each resource element ``e`` (``e < 64``) of a group holds row ``e`` of a 64 x 64 Hadamard
matrix times an amplitude ``A`` on the 64 antennas. ``A`` is the largest value up to 0x7fff for
which the double-precision unbiased MMSE filter of the draw keeps every output below 7 in
magnitude, so no output saturates and the outputs use as many of their bits as possible. The
filter follows as ``W = X Had 2^15 / (64 A)``, where ``X`` holds the outputs of the 64 elements.
Probing one antenna at a time does not work at rms 2^-2: the outputs are then only a few
hundred LSB, and their rounding alone costs up to 0.14 dB. A draw with a saturated output counts
as a failure.

Results of ``make sinr-rtl`` (1,000 draws per level, seed 2024, about 45 seconds, bit-exact
against the model on all 2,000 groups):

.. list-table::
   :header-rows: 1

   * - Channel RMS
     - Mean deviation
     - Worst deviation
     - Layers beyond 0.1 dB
   * - 2^-6
     - -0.022 dB
     - -0.060 dB
     - 0 of 8,000
   * - 2^-2
     - -0.003 dB
     - -0.011 dB
     - 0 of 8,000

The RTL meets the requirement at both levels, with the same draws and nearly the same figures as
the model's 16-bit filter above.

Testbench
---------

The top-level testbench runs ``sq_top`` in Verilator with assertions on and a random initial
state. It is written in SystemVerilog with plain classes, queues and tasks. The test sequences,
the APB driver, the AXI memory models and the scoreboard are SystemVerilog, and only the
reference model and a thin DPI layer around it are C. System memory is one sparse memory of
64-byte lines with a write count per byte, shared by the three AXI memory models, the tests and
the scoreboard. The reference model reads it through an exported function and writes into a
second sparse memory that holds the expected bytes.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``sq_tb_top.sv``
     - Clock, reset, the block, the memory models, reset pin checks and the test start.
   * - ``sq_tb_if.sv``
     - The APB interface and the reset, interrupt and watchdog signals seen by the tests.
   * - ``sq_tb_pkg.sv``
     - Register offsets and fields written from the interface chapter, the sparse memory, the
       job class (descriptor encoding, memory layout and admission cost), error injection, the
       write log, the scoreboard, the APB driver, the cover groups and the AXI memory model
       class.
   * - ``sq_tb_env.sv``, ``sq_tb_tests.svh``, ``sq_tb_corner.svh``
     - The environment class: register and ring driver tasks and the test sequences.
   * - ``sq_tb_cover.svh``
     - Test sequences for cover points and RTL branches that the other tests do not reach.
   * - ``sq_tb_axi_mem.sv``
     - AXI memory model wrapper, one instance per manager, with its hold assertions.
   * - ``sq_tb_watchdog.sv``
     - Cycle watchdog.
   * - ``sq_tb_dpi.cpp``
     - DPI layer of the reference model: job run, cost and reset.
   * - ``sq_tb_props.sv``
     - The properties of the formal proofs as concurrent assertions, bound into the units
       (Formal proofs).

The tests, the drivers and the scoreboard are class methods rather than module tasks or package
functions. Verilator copies a module task or package function into every caller, and with the
test sequences as module tasks the generated code grew past 5 MB and took most of the build to
compile.

A job is built as a ``sq_tb_job`` object. Its memory layout places the antenna-side array (y in
UL, z in DL) and the layer-side array (x in UL, s in DL) by direction, and the scoreboard finds
the outputs of a group on either side, so a DL job can be carried once the model runs one.

APB
~~~

The bus-functional model changes its outputs on the falling clock edge and samples the transfer
at the rising edge, so the block never sees an input in transition. Each access starts with a
setup phase, and PPROT and the unused PWDATA of a read are random. The driver checks that
``o_pready`` rises in the second cycle of the access phase and that ``o_pslverr`` is low, except
where a test expects an error. A reset followed by an access in the first cycle after
``i_rst_n`` rises is one task, so the setup phase coincides with the first cycle out of reset.

AXI memory models
~~~~~~~~~~~~~~~~~

Each model samples the block's outputs at the rising edge and drives registered ready, valid and
payload signals. Every transaction gets its own latency, drawn from 0 to a maximum of 200 cycles
by default. Read beats are returned one at a time from a randomly chosen burst whose latency has
expired, so the data of different IDs is interleaved and returned out of order, while bursts of
the same ID keep their order. Write data may be accepted before its address. The models are reset
with the block through ``i_rst_n`` and drop everything outstanding.

.. list-table::
   :header-rows: 1
   :widths: 31 23 23 23

   * - Setting
     - Default
     - Heavy backpressure
     - Latency only
   * - Latency per transaction
     - 0 to 200 cycles
     - 0 to 200 cycles
     - 0 to 200 cycles
   * - AWREADY, WREADY, ARREADY high
     - 70% of cycles
     - 15% of cycles
     - always
   * - RVALID, BVALID offered
     - 70% of cycles
     - 20% of cycles
     - whenever a response is due

The cycle target is stated for random latency alone, so ``ul_full`` measures it with the
latency-only setting.

An error range names an address range, the managers it applies to and the direction. A read
burst that overlaps the range returns SLVERR or DECERR on every beat and no data, and a write
burst that overlaps it writes nothing and gets the error response. Its strobed bytes still count
as written, so a failed record write is seen as issued.

The models fail the test on any of these:

* a burst longer than 16 beats, a burst that crosses a 4 KB boundary, an address not aligned to
  the bus width, a size other than the bus width, a burst type other than INCR, a cache value
  other than 4'b0011 or a protection value other than 3'b000;
* a request or write beat that changes or is withdrawn before it is accepted;
* WLAST on the wrong beat, or ``wvalid`` for a burst before its ``awvalid``;
* a sample manager reusing an ID that is outstanding, more than 32 reads or 16 writes
  outstanding, a descriptor manager burst with an ID other than 0, a descriptor read that is not
  one 2-beat burst at a 64-byte boundary, or a status write that is not one beat with one aligned
  4-byte strobe;
* a valid or ready asserted by the block after the first reset edge while ``i_rst_n`` is low.

Concurrent assertions in the model check the same hold rules independently.

Scoreboard
~~~~~~~~~~

Before the ring head is written, the reference model runs every posted descriptor against an
overlay of memory, so it sees the inputs and the earlier jobs' results but leaves memory
untouched. The overlay keeps each byte the model wrote and how many jobs wrote it. After the
ring has drained the scoreboard checks that:

* every byte the model wrote was written by the block with the model's final value;
* every record and status byte was written exactly as many times as the model wrote it;
* the block wrote no other byte (each strobed byte of every write burst is counted);
* LAST_STATUS, LAST_TAG and the interrupt status agree with the model's status words.

A mismatch is reported with its address, the expected and observed byte, and the job, group,
layer, element, symbol and subcarrier (or record offset) it belongs to.

After an abort or a bus error the model cannot know which groups ran, so the scoreboard checks the
invariants instead. The job status word carries the expected code and the group count. Every
group has exactly one record write, records are written in group order on manager 1 only, and
no DONE record follows a BUS_ERROR or ABORTED one. A record is issued only after the write
responses of its group's outputs. A DONE record and its group's outputs match the model, a
record of a group that did not run holds only its index, status and tag, and no byte outside the
model's footprint is written.

Cost monitor
~~~~~~~~~~~~

``sq_tb_cost_mon.sv`` counts every cycle in which the array issue slot is owned by an uplink
command of the running job and charges it to the command's group, which may own at most the
array cycles that the Admission section admits for it. The Gram passes of retries are charged to
the job's retry allowance of ``min(RETRY_MAX, n)`` times the Gram term plus 16 cycles, and so are
the cycles by which the pass after a retry overruns its group's bound, up to 16 per retry. The
monitor fails when a group or the retry allowance is exceeded, when a job takes more retries than
RETRY_MAX allows, and when the group bounds and the allowance do not add up to the cost computed
by the job queue. It takes RETRY_MAX from the value with which the testbench costed the job.

Uplink groups are held to the bound of the Admission section and downlink groups to
``sq_model_dl_group_cost``, at both sizes. A precoding window that straddles two groups counts for
the first (interface chapter, Downlink cost).

Array monitor
~~~~~~~~~~~~~

``sq_tb_array_mon.sv`` reads the array's command port (``i_cmd_valid``, ``o_cmd_ready``,
``i_cmd``, ``i_dl_cmd``) and its norm drain (``o_norm_valid``, ``o_norm``), which the array
chapter names, by hierarchical reference and without driving anything. It counts accepted
commands by kind (downlink Gram, retry Gram, norm pass, write pass, precoding) and norm beats by
group, and notes the kind of command that precedes each retry. The tests ``d4_dl_fold_abort``,
``d4_dl_fold_reset`` and ``d4_dl_fold_retry`` use it to time their events to the folds of a
norm pass.

Cover points
~~~~~~~~~~~~

The test plan's cover points are cover groups in ``sq_tb_pkg.sv``. Every run writes its counts to
``build/tb/logs/NAME.cov`` (``build/tb4/logs`` at D = 4), and ``make coverage`` (Coverage
section) merges them and fails when a bin is not hit. Verilator's ``get_coverage()`` returns 0, so
the figures are read from these files.

Verilator keeps every bin of a plain cross and ignores ``binsof``, so a cross cannot leave out a
combination that never occurs. Where a cross would hold such a combination, the group samples one
coverpoint per value of the first item under ``iff`` instead, with only the bins that can occur.
Every bin in the groups is therefore in the plan.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Group
     - Cover points and sampling
     - Crosses
   * - ``cg_job``
     - Direction, mode, N, L (1 to 8 each, above 8), G, partial last group and S (1, 2 to 6,
       7 to 11, 12, 13, 14) of every posted job that passes the field checks.
     - mode x N, mode x L, N x L, G x partial last group
   * - ``cg_group``
     - Mode (MMSE, ZF, RZF) and each record flag (RETRIED, SINGULAR, REF_FLOOR, LAYER_FLOOR,
       SINR_SAT, RETRY_DENIED) of every group of a DONE job.
     - mode x RETRIED, RETRIED x SINGULAR, mode x REF_FLOOR
   * - ``cg_outcome``
     - Status code of every job, termination cause (abort, the bus error channel, or none for a
       job that completed) and its phase (before the first record, between records, after the
       last). For an abort or a descriptor read error the phase is taken from the records of the
       running job in memory when the abort was written or the error returned, and for a status
       write error from the records of its job. For a bus error of a job it follows from the first
       record that is not DONE.
     - cause x phase
   * - ``cg_bus``
     - Port, channel (AW, W, AR, R, B), handshake state (transfer, valid held without ready) and
       the bus setting of the test, every cycle in which a valid is high.
     - port x channel x state, channel x state x setting

The following combinations are left out of the plan. All but the last cannot occur.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Combination
     - Reason
   * - MMSE with L above 8, N = 8 with L above 8
     - The field checks refuse them (L <= 8 in the uplink, L <= N).
   * - G = 1 with a partial last group
     - A group of one resource block is always whole.
   * - Channel read, sample read or sample write error after the last record
     - A group's record is issued only after its reads and the write responses of its outputs, so
       no such error can follow the last record.
   * - Record write error after the last record
     - The record whose write fails is not in memory, so some record is always missing.
   * - Status write error between records
     - The status is written after the last record of its job.
   * - Completed job before the first record or between records
     - A completed job has all its records.
   * - B held without BREADY on any port, R held without RREADY on the descriptor manager
     - The block holds BREADY high on every port, and RREADY high on the descriptor manager,
       whenever a response can be due.
   * - AW, W or AR held without ready under the latency-only and stall-free settings
     - These settings keep every ready high.
   * - R held without RREADY under heavy backpressure
     - RREADY falls only when the two-entry landing queue of ``sq_hbuf`` is full, which takes
       three beats in a row while the array reads the bank being landed. With RVALID offered in
       20% of cycles the lists never produced it. The stall is hit under the other four
       settings.

Reset, watchdog and random state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The simulator is built with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, so every register starts at a random value until reset. Each test
sets a cycle limit. When it expires the watchdog prints the test's verdict as a failure and stops
the simulation, so a hang is reported as a failure. An assertion in the block also stops the
simulation, and the test is then reported as failed with the cycle at which it stopped.

``sq_tb_reset_check.sv`` is bound to ``sq_top`` in every top-level test. Its concurrent
assertions hold ``o_pready``, ``o_pslverr``, ``o_irq``, the ``valid`` of every address and write
channel and ``bready`` and ``rready`` of all three managers low in every cycle in which ``i_rst_n``
is low, and fail the test otherwise. This includes the power-on reset, whose registers start at
random values, and the cycle in which ``i_rst_n`` is first sampled low after running, because the
block gates these outputs with ``i_rst_n``. ``dl_reset_mid_job`` also checks that both of its
resets were entered with AXI traffic in flight.

Running
~~~~~~~

.. code-block:: sh

   make -C dv/tb            # build into build/tb
   make -C dv/tb run        # every test, long ones included
   make -C dv/tb ci         # the CI subset
   bash dv/tb/run.sh smoke abort
   SEEDS="1 2 3 4 5" bash dv/tb/run.sh all
   bash dv/tb/run.sh d4     # build into build/tb4 at D = 4 and run its list

The RTL file list is ``rtl/sq_top.f``. Each test is one simulator run with ``+test=NAME`` and
``+seed=N`` (default 1, or ``SEED`` in the environment of ``run.sh``), and its log is kept in
``build/tb/logs``. With a list of seeds in ``SEEDS`` every test runs once per seed, and its
verdict and log are named ``NAME@SEED``. A test prints ``PASS`` or ``FAIL`` with its error and
cycle counts, and the run ends with ``N passed, N failed`` and fails when any test fails or
prints no verdict. Tests run in parallel on all cores, or on ``JOBS`` of them. Every committed
case file in ``dv/tests/cases/top`` is also run as a test named ``case_<file name>``.

The ``ci`` list holds every test except those listed as known issues, which only ``all`` adds,
because the mutant runs use ``ci`` and must not count a known failure as a kill. ``make test``
runs ``all``, and ``make -C dv/tb long`` runs the two full jobs alone.

To reproduce a failure on one uplink job, the test ``job`` runs the job given in the environment
variable ``SQ_JOB`` as ``mode,N,L,first,last,G,S`` (for example ``SQ_JOB=0,8,4,0,1,1,1``), which
``run.sh`` passes to the simulator as ``+job=``. The layout of every job (base addresses and
strides) is printed in the log. Likewise ``abort_one`` aborts the ``abort`` test's job once
record ``r`` is in memory and ``d`` more cycles have passed, with ``SQ_ABORT=r,d`` (``+abort=``,
and ``r = -1`` aborts ``d`` cycles after STATUS.BUSY is read). The test ``sinr_rtl`` is not a
simulator run of its own: ``run.sh`` starts ``dv/scripts/sinr_rtl.py``, which runs the simulator
once with ``+test=case_sinr_rtl`` on the case file it wrote, and takes that script's verdict.

Layout size
~~~~~~~~~~~

``bash dv/tb/run.sh d4`` builds its own simulator at D = 4 with ``make -C dv/tb BUILD=build/tb4
DUT_PARAMS=-GD=4`` (``BUILD`` in the environment selects another folder) and runs the list
``d4_tests`` of ``run.sh``. A build folder records its parameters and is verilated again when they
change. The array folds every uplink and downlink shape onto its 4 x 4 cells, so the list holds the
tests whose jobs finish within seconds at D = 4, and six tests of its own: ``d4_ul_64x8`` and
``d4_dl_64x16`` for the largest shape of each direction, ``d4_dl_shapes`` for a random mix of
downlink shapes, and ``d4_dl_fold_abort``, ``d4_dl_fold_reset`` and ``d4_dl_fold_retry``, which
time an abort, a reset or a retry to the folds of a norm pass. ``reset_first_cycle`` is in the
list too.

The testbench passes D to the tests. The expected admission cost and the cost monitor's bound of
every downlink group then come from the reference model at D = 4. Where a test uses N = 16 and
L = 4 at D = 16 (``desc_invalid``, ``admission``, ``reset_mid_job`` and the abort, prefetch and
bus error tests), it uses N = 8 and L = 2. ``admission_slot`` leaves out its inversion-bound jobs,
and ``dl_err_read`` sets SLOT_LEN to 2^20 so that its eight groups (about 369,000 array cycles at
D = 4) are admitted. The other tests run their D = 16 jobs unchanged. ``dl_budget`` is not in the
list, because it checks the D = 16 rows of the downlink cost table. Tests outside the list run at
D = 16 only.

The table gives the simulated cycles of each test and its wall time at seed 1, measured with two
simulations in parallel on a shared 8-core machine. The whole list takes about 98 seconds of
simulation, and the simulator build 2 to 8 minutes.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time (s)
   * - ``smoke``
     - 993
     - 0.2
   * - ``regs``
     - 297
     - 0.2
   * - ``ul_symbols``
     - 16,913
     - 1.5
   * - ``desc_invalid``
     - 3,325
     - 0.4
   * - ``admission``
     - 3,906
     - 0.4
   * - ``admission_slot``
     - 6,427
     - 0.6
   * - ``reset_mid_job``
     - 4,461
     - 0.5
   * - ``abort``
     - 9,029
     - 0.9
   * - ``abort_prefetch``
     - 7,569
     - 0.5
   * - ``disable_prefetch``
     - 8,980
     - 0.9
   * - ``err_sample_read``
     - 2,907
     - 0.4
   * - ``err_sample_write``
     - 3,948
     - 0.4
   * - ``err_record_write``
     - 5,610
     - 0.4
   * - ``err_desc_read``
     - 3,372
     - 0.5
   * - ``err_status_write``
     - 1,184
     - 0.1
   * - ``d4_ul_64x8``
     - 6,387
     - 0.6
   * - ``ul_antennas``
     - 7,771
     - 0.8
   * - ``ul_layers``
     - 14,035
     - 1.2
   * - ``ul_random``
     - 65,379
     - 5.2
   * - ``case_ul_mmse_sigma2_zero``
     - 2,485
     - 0.4
   * - ``case_ul_planes_partial_group``
     - 3,935
     - 0.5
   * - ``case_ul_condition``
     - 4,458
     - 0.5
   * - ``case_ul_square_8x8_zf``
     - 2,370
     - 0.3
   * - ``d4_dl_64x16``
     - 68,439
     - 4.6
   * - ``d4_dl_shapes``
     - 40,588
     - 3.2
   * - ``dl_smoke``
     - 979
     - 0.3
   * - ``dl_zf``
     - 46,103
     - 3.9
   * - ``dl_rzf``
     - 46,103
     - 3.8
   * - ``dl_random``
     - 96,747
     - 10.1
   * - ``dl_layers_one``
     - 12,351
     - 1.4
   * - ``dl_square_8x8_zf``
     - 10,438
     - 0.9
   * - ``dl_zero_group``
     - 45,835
     - 4.9
   * - ``dl_identical_zf``
     - 5,684
     - 0.8
   * - ``ul_dl_switch``
     - 36,629
     - 3.6
   * - ``dl_abort``
     - 25,415
     - 2.3
   * - ``dl_err_read``
     - 195,680
     - 18.7
   * - ``dl_reset_mid_job``
     - 40,018
     - 6
   * - ``dl_coef_single_slot``
     - 79,907
     - 11
   * - ``dl_record_wait``
     - 20,930
     - 3
   * - ``dl_odd_first``
     - 10,480
     - 2
   * - ``dl_single_symbol``
     - 84,717
     - 12
   * - ``dl_identical_power``
     - 8,306
     - 1
   * - ``dl_phase_counters``
     - 37,792
     - 5
   * - ``reset_first_cycle``
     - 5,620 (fails, known issue)
     - 1
   * - ``d4_dl_fold_abort``
     - 89,347
     - 14
   * - ``d4_dl_fold_reset``
     - 46,037
     - 7
   * - ``d4_dl_fold_retry``
     - 23,286
     - 6

Test plan
---------

All tests use fixed seeds. Input data is drawn from the seed at run time, and addresses are
placed above 4 GB with random 64-byte offsets within a page, so that bursts cross pages and the
upper address bits are exercised. Uplink jobs are MMSE unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Checks
   * - ``smoke``
     - N = 8, L = 2, resource blocks 0 to 1, G = 1, S = 1.
     - Scoreboard, JOB_CYCLES.
   * - ``regs``
     - ID read in the first cycle after the initial reset, then every register and counter at
       reset, unmapped addresses, field widths, byte strobes, abort while idle, a second reset
       with CTRL written in its first cycle.
     - Reset values, PSLVERR, read-back, RETRY_MAX at 8 after both resets and bits 31:9 reading
       0.
   * - ``ul_full``
     - N = 64, L = 8, resource blocks 0 to 272, G = 1, S = 12, latency up to 200 cycles and no
       other backpressure.
     - Scoreboard, JOB_CYCLES and the testbench's count against 110,592 cycles.
   * - ``ul_full_backpressure``
     - The same job with the default backpressure.
     - Scoreboard. The cycle counts are printed and not held to the target.
   * - ``ul_antennas``
     - N = 8, 16, 32 and 64 in one ring batch.
     - Scoreboard.
   * - ``ul_layers``
     - L = 1 to 8 at N = 16, MMSE and ZF alternating.
     - Scoreboard.
   * - ``ul_groups``
     - G = 1, 2 and 4, partial last groups, the top resource block.
     - Scoreboard.
   * - ``ul_symbols``
     - S = 1 to 14.
     - Scoreboard.
   * - ``ul_ring``
     - Ten jobs through a ring of four entries, posted while the ring runs.
     - Scoreboard, RING_TAIL wrap.
   * - ``ul_random``
     - Twelve random jobs (N, L, range, G, S, mode, noise including both zeros, slot, input
       levels, strides with gaps) and random bus settings.
     - Scoreboard.
   * - ``ul_zf``
     - ZF at 8 x 8 (square), 16 x 4, 64 x 8 and 32 x 1.
     - Scoreboard.
   * - ``ul_zero_channel``
     - One all-zero channel group, MMSE and ZF.
     - Scoreboard, record flags printed.
   * - ``ul_singular``
     - Two identical user columns in one group under ZF, at two channel levels 30 dB apart.
     - Scoreboard, RETRIED or SINGULAR set.
   * - ``desc_invalid``
     - One descriptor per field check, one failing three checks, then a negative zero noise and
       reserved bit 19.
     - Status code and cause bits, no other write, FAIL interrupt.
   * - ``admission``
     - A job one cycle over 90% of the slot, a job exactly at 90%, the same slot again, a new
       slot, an INVALID job and a smaller job in a further slot.
     - REFUSED and accepted as computed by the testbench's own cost formula, which is also
       compared with the model's. Both include the retry term of RETRY_MAX at reset, so the
       search for a cost divisible by 9 runs over symbol counts 2 to 5.
   * - ``admission_slot``
     - SLOT_LEN set so that one array-bound job (8 x 1, 19 groups) costs two thirds of the limit.
       Two such jobs in one slot, a small job in the same slot, the same job in two further slots,
       then the same pattern with an inversion-bound job (8 x 8 over seven groups, so that its
       eight retries keep its inversion cost near the array cost of the first), and an
       array-bound job in the slot of an inversion-bound one.
     - Scoreboard. The second job of each slot is REFUSED, the small job and the others are
       accepted (the two sums are kept apart), as the model's admission gives.
   * - ``ul_backpressure``
     - Three jobs under heavy backpressure.
     - Scoreboard.
   * - ``reset_mid_job``
     - Reset after the fifth record with CTRL written in the first cycle out of reset, then a job
       from a fresh ring. A second reset with RING_BASE_LO written in its first cycle, then a job.
     - Writes only inside the job's footprint, registers at reset, later jobs by scoreboard.
   * - ``abort``
     - Abort once the job is busy, after records 2, 11 and 22 of 24, then abort while idle and a
       job after it.
     - Termination invariants, status ABORTED, ENABLE cleared, RING_TAIL advanced, IDLE.
   * - ``abort_prefetch``
     - Job A (24 groups) with job B posted behind it. Abort once B's descriptor has been read
       and A has four records out. B's entry is then rewritten with job C (other addresses, tag
       and mode) and ENABLE is set. SLOT_LEN admits A with B or A with C, but not all three.
     - A as for ``abort``, the entry read again after the enable, C by scoreboard (so B's cost
       was not kept in the slot sums), no write to B's regions, RING_TAIL past A and C.
   * - ``disable_prefetch``
     - As ``abort_prefetch``, with ENABLE cleared in place of the abort.
     - A by scoreboard, no start while disabled, then as ``abort_prefetch``.
   * - ``err_sample_read``
     - SLVERR on one sample read burst, DECERR on one channel read burst, then a clean job.
     - Termination invariants, status BUS_ERROR, ERR_CODE, ERR_ADDR equal to the burst of the
       first error response, ENABLE kept.
   * - ``err_sample_write``
     - DECERR on an output write of group 5, SLVERR on one of group 0, then a clean job.
     - As above.
   * - ``err_record_write``
     - DECERR on every record from group 3 on, SLVERR on every record, then a clean job.
     - One record write per group, every group's outputs match the model, channel 4 in ERR_CODE.
   * - ``err_desc_read``
     - SLVERR on a descriptor read, then ENABLE written from 0 to 1.
     - HALT interrupt, HALTED, ENABLE cleared, RING_TAIL kept, ERR_CODE and ERR_ADDR, no write,
       then the job runs after the new enable.
   * - ``err_status_write``
     - DECERR on the status write.
     - HALT interrupt, HALTED, RING_TAIL kept, outputs match the model.
   * - ``case_*``
     - The committed case files, in batches of up to 15 jobs.
     - Scoreboard, model status against the file.
   * - ``ul_identical_zf``
     - ZF 32 x 4 over five groups with two identical user columns in the middle group, between
       two ordinary MMSE jobs.
     - Scoreboard, CNT_RETRY advanced by exactly one, record flags RETRIED alone on that group
       and none elsewhere, positive loading in its record, status flags RETRIED.
   * - ``ul_layers_one``
     - L = 1 at N = 64 (G = 2 with a partial last group), N = 8 (ZF) and N = 32 (ZF, G = 4),
       between two ordinary jobs.
     - Scoreboard, record SINR words of layers 1 to 15 zero.
   * - ``ul_square_8x8_zf``
     - Two 8 x 8 ZF jobs (Rayleigh channel at rms 2^-3, and the default fill with G = 2),
       between two ordinary jobs.
     - Scoreboard.
   * - ``ul_zero_group``
     - Group 3 of seven (16 x 4) and of five (64 x 8) all zero, under MMSE and ZF.
     - Scoreboard, ZF flags REF_FLOOR and SINGULAR, MMSE flag LAYER_FLOOR with every layer in
       the floor mask, zero outputs, no retry, no flag on the other groups.
   * - ``ul_weak_rayleigh``
     - 64 x 8 MMSE and ZF, twelve Rayleigh groups at rms 2^-6 / 31.6 (30 dB below nominal).
     - Scoreboard, no record flag, no retry.
   * - ``ul_singular_batch``
     - ZF 16 x 8 over 24 groups with group 11 singular, so later groups hold every matrix slot
       while it retries.
     - Scoreboard, one retry, RETRIED on group 11 alone.
   * - ``ul_phase_counters``
     - 64 x 8 MMSE over ten groups with S = 12 and no bus latency or backpressure.
     - CNT_GRAM, CNT_FILTER and CNT_DETECT each count, and their sum is at most the job's
       admitted array cycles, which the Admission section states as an upper bound.
   * - ``abort_retry``
     - ZF 16 x 4 over 24 groups, identical columns from group 4 on, abort as soon as CNT_RETRY
       moves, then a ZF job with a retry.
     - Termination invariants, status ABORTED, ENABLE cleared, IDLE, RETRIED on DONE groups 4 to
       11 and SINGULAR with RETRY_DENIED from group 12 on, the next job by scoreboard.
   * - ``err_record_unmapped``
     - 8 x 2 over 220 groups with DECERR on the record area from group 200 on, then a clean
       job.
     - Exactly one record burst per group, status BUS_ERROR, ERR_CODE channel 4 and ERR_ADDR at
       the record of group 200, records 0 to 199 DONE, every output by the model, RING_TAIL.
   * - ``sinr_rtl``
     - ``dv/scripts/sinr_rtl.py`` with 20 draws per channel level (see Accuracy).
     - Bit-exact scoreboard of the jobs, SINR within 0.1 dB of double precision.
   * - ``d4_ul_64x8`` (D = 4 only)
     - 64 x 8 MMSE over four groups with S = 2.
     - Scoreboard.
   * - ``d4_dl_64x16`` (D = 4 only)
     - DL 64 x 16 under the default backpressure, each job in its own slot: ZF over resource
       blocks 40 to 43 (G = 1, S = 3), RZF over 263 to 272 (G = 4, partial last group, S = 2) and
       ZF over 100 to 104 (G = 2, partial last group, S = 2).
     - Scoreboard, every job DONE.
   * - ``d4_dl_shapes`` (D = 4 only)
     - Twelve short DL jobs, each in its own slot. N takes 8, 16, 32 and 64 in turn, L is random
       up to min(N, 16) (16 and 1 once each), and G, the first resource block, up to two groups
       with partial last groups, S of 1 or 2, ZF or RZF, regularization, input levels and strides
       with gaps are random, as are the bus settings.
     - Scoreboard, every job DONE.
   * - ``dl_smoke``
     - DL ZF, N = 16, L = 4, resource blocks 0 to 1, G = 1, S = 1, no bus latency.
     - Scoreboard, JOB_CYCLES.
   * - ``dl_zf``
     - DL ZF at 8 x 5, 16 x 12, 32 x 16, 64 x 16 (top resource block), 64 x 9 and 32 x 3, G = 1, 2
       and 4 with partial last groups, S = 1 to 4, default backpressure.
     - Scoreboard.
   * - ``dl_rzf``
     - The shapes of ``dl_zf`` under RZF, regularization 10^-3, 2^-24 (twice), 0.01 and 0.
     - Scoreboard.
   * - ``dl_random``
     - Twelve random DL jobs (N, L up to 16, range, G, S, ZF or RZF, regularization, slot, input
       levels, strides with gaps) and random bus settings.
     - Scoreboard.
   * - ``dl_layers_one``
     - DL with L = 1 at N = 64 (G = 2, partial last group), 8, 32 (G = 4) and 64 (S = 5), between
       two ordinary DL jobs.
     - Scoreboard, column scales and filter shifts of layers 1 to 15 zero.
   * - ``dl_square_8x8_zf``
     - Two DL 8 x 8 ZF jobs (Rayleigh channel at rms 2^-3, and the default fill with G = 2),
       between two ordinary DL jobs.
     - Scoreboard.
   * - ``dl_zero_group``
     - Group 3 of seven (16 x 4) and of five (64 x 16) all zero, under ZF and RZF.
     - Scoreboard, ZF flags REF_FLOOR and SINGULAR, RZF flag LAYER_FLOOR with every layer in the
       floor mask, zero outputs, no retry, no flag on the other groups.
   * - ``dl_identical_zf``
     - DL ZF 32 x 4 over five groups with two identical user columns in the middle group, between
       two RZF jobs.
     - Scoreboard, CNT_RETRY advanced by exactly one, RETRIED alone on that group, positive
       loading, status flags RETRIED.
   * - ``ul_dl_switch``
     - A 64 x 8 UL job, a 64 x 16 DL RZF job and a 16 x 4 UL ZF job in one ring batch, with
       AWREADY and WREADY high in 15% of cycles and BVALID offered in 20%.
     - Scoreboard, every job DONE.
   * - ``dl_abort``
     - DL RZF 16 x 8 over 24 groups, aborted once busy and after records 2, 11 and 22, then a DL
       job.
     - Termination invariants as for ``abort``, the last job by scoreboard.
   * - ``dl_err_read``
     - DL ZF 64 x 16 over eight groups of G = 4 with S = 14 and SLVERR on a symbol line of group 5
       in symbol 1, then a DL job.
     - Termination invariants, status BUS_ERROR, ERR_CODE channel 2, ERR_ADDR of the first error
       response, ENABLE kept, the last job by scoreboard.
   * - ``dl_budget``
     - DL ZF 64 x 16 over 273 resource blocks with G = 4, S = 12 in one slot and S = 11 in the next,
       latency only.
     - Costs as in the downlink cost table plus eight retries of 80 array and 1,200 inversion
       cycles (171,168 array cycles at S = 12, 158,080 and 92,400 at S = 11), S = 12 REFUSED,
       S = 11 by scoreboard with JOB_CYCLES within SLOT_LEN. CNT_PRECODE cycles per resource
       element are printed.
   * - ``dl_reset_mid_job``
     - DL RZF 32 x 8 over 14 groups with S = 4 under random bus settings, reset after the fifth
       record with CTRL written in the first cycle out of reset, then a DL ZF job from a fresh
       ring. A DL ZF job reset after its third record with RING_BASE_LO written in the first
       cycle, then a DL RZF job.
     - Writes only inside the footprint of the interrupted jobs, registers at reset, later jobs by
       scoreboard.
   * - ``ul_retry_allowance``
     - RETRY_MAX 2. A ZF job of twelve groups (16 x 4, or 8 x 2 at D = 4) with identical user
       columns in groups 1, 4, 5, 8 and 10 and an all-zero group 3, an MMSE job, and a ZF job
       with failing groups 0 and 2.
     - Scoreboard, RETRIED on groups 1 and 4, SINGULAR and RETRY_DENIED with loading 0 and zero
       outputs on groups 5, 8 and 10, REF_FLOOR and SINGULAR on group 3, RETRIED on both failing
       groups of the last job, no other flag, status flags, CNT_RETRY advanced by four.
   * - ``dl_retry_allowance``
     - The same in the downlink (16 x 4 ZF, RZF, ZF).
     - As ``ul_retry_allowance``.
   * - ``retry_max_zero``
     - RETRY_MAX 0 with two failing groups in an UL ZF job and a DL ZF job (the DL job at
       D = 16 only). Then job A (24 groups, four failing) posted at RETRY_MAX 0, RETRY_MAX
       written to 3 once STATUS.BUSY is read, and job B (eight groups, four failing) posted
       after the write. Last, SLOT_LEN set so that a job fits without a retry: the job is posted
       at RETRY_MAX 1 and again, in another slot, at RETRY_MAX 0.
     - Scoreboard, every failing group denied at RETRY_MAX 0 and no retry counted, A with every
       failing group denied and B with three retried and the fourth denied (CNT_RETRY advanced by
       three), the job REFUSED at RETRY_MAX 1 and DONE at RETRY_MAX 0.
   * - ``ul_mmse_retry``
     - MMSE 16 x 4 over six groups with sigma^2 = 0, identical user columns in group 1 and an
       all-zero channel in group 4.
     - Scoreboard, RETRIED on group 1, REF_FLOOR and SINGULAR with zero outputs on group 4.
   * - ``dl_rzf_retry``
     - The same in the downlink under RZF with a regularization of 0.
     - As ``ul_mmse_retry``.
   * - ``retry_singular``
     - RETRY_LOAD 0, then a UL and a DL ZF 16 x 4 job with identical user columns in group 1.
     - Scoreboard, RETRIED and SINGULAR with zero outputs on group 1 of both jobs.
   * - ``ul_dl_shapes``
     - UL MMSE 64 x 2, UL ZF 64 x 3 (G = 2, partial last group), DL RZF 32 x 7 and DL ZF 32 x 7
       (G = 4).
     - Scoreboard, every job DONE.
   * - ``dl_desc_invalid``
     - DL descriptors with L = 17, with L = 9 at N = 8, with MMSE, and with L = 0 and mode 3.
     - Status code and cause bits.
   * - ``abort_last_record``
     - Write responses offered in 10% of cycles. A four-group job is aborted in the first cycle in
       which all its records are in memory, up to four times until one ends ABORTED.
     - Termination invariants, status ABORTED with every record DONE, or the job by scoreboard
       when it completed first. ENABLE cleared and IDLE in both cases.
   * - ``err_chan_read_late``
     - 64 x 8 over 24 groups with SLVERR on the channel block of the last group, then a clean job.
     - Termination invariants, status BUS_ERROR, ERR_CODE channel 1 and ERR_ADDR, ENABLE kept.
   * - ``err_desc_prefetch``
     - Job A (twelve groups) running and job B posted behind it with SLVERR on B's descriptor:
       once after A's third record and once after A's last record is in memory (up to three
       times until the error returns before A's status is written). ENABLE is then written from
       0 to 1.
     - HALT interrupt, HALTED, ENABLE cleared, ERR_CODE and ERR_ADDR, A DONE and RING_TAIL past A
       only, then B runs after the enable, both by scoreboard.
   * - ``err_status_write_invalid``
     - DECERR on the status write of a descriptor that fails the antenna check, then ENABLE
       written from 0 to 1 and a clean job.
     - HALT interrupt, HALTED, ENABLE cleared, RING_TAIL kept, ERR_CODE and ERR_ADDR, the entry
       INVALID after the enable.
   * - ``err_record_last``
     - DECERR on the record of the last of 16 groups, then a clean job.
     - Termination invariants, records 0 to 14 DONE, every output by the model, status
       BUS_ERROR, ERR_CODE channel 4, ENABLE kept.
   * - ``err_desc_discarded``
     - SLVERR on a descriptor read with R beats offered in 5% of cycles. ENABLE is cleared once
       the read is issued and before its response, then set again.
     - No interrupt, HALTED clear, ERR_CODE 0, RING_TAIL kept, the entry read again after the
       enable and the job by scoreboard.
   * - ``dl_coef_single_slot``
     - DL jobs at L = 9 to 16 (N = 16, 32 and 64, or 16 and 32 at D = 4), four single-symbol
       groups each, ZF and RZF, without stalls. Then L = 9 and 16 at N = 32 with S = 2 under the
       default backpressure.
     - Scoreboard, every job DONE, assertion ``coef_single_slot`` of the coefficient store.
   * - ``dl_record_wait``
     - DL ZF 16 x 4 over 48 groups and RZF 8 x 2 over 40 groups, G = 1 and S = 1, BVALID offered
       in 1% of cycles and a latency up to 400 cycles.
     - Scoreboard, every job DONE, at least eight groups at once with every output burst issued
       and no record issued (from the write log of the memory models).
   * - ``dl_odd_first``
     - DL jobs with L = 1 and 2 whose first resource block is odd (7, 101, 33, 271, 3 and 45),
       N = 8 to 64, G = 1, 2 and 4, S = 1 to 14.
     - Scoreboard, every job DONE.
   * - ``dl_single_symbol``
     - DL jobs with S = 1 at L = 16 (64 x 16, 32 x 16 with G = 2, 16 x 16 with G = 4) and L = 4
       (16 x 4, 64 x 4, 8 x 4), default backpressure.
     - Scoreboard, every job DONE within the watchdog.
   * - ``dl_identical_power``
     - DL ZF 32 x 4, 8 x 2 (Rayleigh channel at rms 2^-1) and 64 x 8, with two identical user
       columns in one group each. In that group layer ``j`` alone carries -1.0 on subcarrier ``j``
       of symbol 0.
     - Scoreboard, CNT_RETRY advanced by three, RETRIED on those groups only. For every layer of
       those groups, ``c_j`` of the record within 0.1 dB of ``1 / |H B e_j|`` computed in double
       precision from the channel in memory with the loading of the record, and the column power
       ``sum |z|^2`` of the unit symbol (which equals ``|W e_j|^2``) within 0.2 dB of 1.
   * - ``dl_phase_counters``
     - RETRY_MAX 0 and the latency-only setting. Six DL jobs run one at a time: 64 x 4 and 64 x 1
       with ten groups of one resource block and one symbol, RZF 64 x 16 with S = 2, ZF 8 x 2
       with G = 2, RZF 32 x 12 with G = 4, RZF 16 x 8 with G = 2 and S = 3.
     - Per job, the admitted cost of the model equals the sum of the terms of the Downlink cost
       table for the build's D, no retry is counted, each of CNT_DL_GRAM, CNT_DL_FILTER and
       CNT_PRECODE is at most the sum of its term over the groups plus the gate allowance of 20
       cycles per group, and the three together are at most the admitted cost.
   * - ``reset_first_cycle``
     - DL RZF 16 x 4 over ten groups, reset after the third record for four cycles with an APB
       write of CTRL driven into the reset, ID read in the first cycle after it. A second reset
       with RING_HEAD written in the first cycle, then the ring set up and enabled. A third reset
       with RING_BASE_LO written in the first cycle, then a DL job posted with RING_HEAD while the
       ring runs.
     - No valid and no bready or rready of any manager, no PREADY, PSLVERR or interrupt in any
       reset cycle, the first one included. The reset was entered with AXI traffic
       in flight, the write during reset had no effect, ID, RING_HEAD read back, the descriptor
       read issued after ENABLE, both later jobs by scoreboard.
   * - ``d4_dl_fold_abort``
     - D = 4, DL RZF 16 x 3 and 16 x 9 over six groups without stalls. A first job measures the
       cycles from the norm command of group 1 to its first norm beat. Each later job is aborted
       ``d`` cycles after that command, for every ``d`` from ``L + 16`` cycles before the beat to
       four cycles after it. Then a DL job.
     - Termination invariants as for ``abort`` after every abort, aborts on both sides of the
       first norm beat, the last job by scoreboard.
   * - ``d4_dl_fold_reset``
     - The sweep of ``d4_dl_fold_abort`` with a reset of two to four cycles in every second
       cycle, RING_SIZE written in the first cycle after each. Then a DL job.
     - Writes only inside the footprint of the interrupted job, STATUS at reset, the last job by
       scoreboard.
   * - ``d4_dl_fold_retry``
     - D = 4, DL ZF 16 x 3, 16 x 9, 32 x 4 (S = 2) and 8 x 2 with two identical user columns in
       groups 1, 2, 3 and 4, without stalls. Then DL ZF 16 x 9 and 16 x 3 over twelve groups with
       S = 3 and identical columns in groups 2, 4, 5, 7, 9 and 11, default backpressure.
     - Scoreboard, CNT_RETRY advanced by four and by twelve, RETRIED on those groups only. At
       least one retry Gram pass follows a norm pass, one a write pass and one a precoding command
       (array monitor).

Planned tests
~~~~~~~~~~~~~

The following cases are in the plan but have no test yet, because the part they exercise is not
built or the check is not written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Planned check
   * - Downlink ZF and RZF with layers of unequal channel energy
     - Bit-exact against the model, and within tolerance of double precision, with one common
       output scale.

Results
~~~~~~~

The full list (58 tests) runs in about 40 seconds with
four simulations in parallel. The build takes about 150 CPU seconds, most of it compiling the
block (CI section).
At seed 1 every test passes. ``dl_budget`` first failed, because the largest accepted 64 x 16
job took 205,062 cycles against SLOT_LEN 184,320 while its precoding commands waited for output
credits. With eight output credits for downlink jobs it takes 164,969 cycles at 4.001 precoding
cycles per resource element. ``ul_phase_counters`` first compared each counter with the columns of the
admission table that the uplink used before admission became an upper bound (CNT_FILTER 384
against 400, CNT_DETECT 2,953 against 2,880). Once the Admission section stated the cost as an
upper bound of the group's array cycles, the test was changed to that rule, and the counters sum
to 3,657 cycles against 3,980 admitted. The D = 4 list (49 tests) passes at seed 1 (Layout size).
At D = 4 ``dl_err_read`` was first REFUSED, because its eight 64 x 16 groups cost about 369,000
array cycles there, so it now sets SLOT_LEN to 2^20 at D = 4. The D = 4 ``ul_random`` first stopped on the scheduler's assertion
``pass_fifo_order``: the last detection pass of a job was still running its empty folds when the
next job started and reset the pass queue, which the scheduler now keeps across a job switch. In both prefetch tests
the descriptor of B had been read before the abort or the disable at every seed.

The tests of the open design-review rows pass at seeds 1 to 3 at both sizes (``make test``, suites
tb and tb4, and ``SEEDS="2 3"`` with ``dv/tb/run.sh``). ``dl_identical_power``
finds ``c_j`` within 0.026 dB of double precision and column powers within 0.032 dB of 1 at seed 1.
In ``dl_record_wait`` eight groups wait for their record at once in both jobs, so every entry of
the record table is held by a waiting group. For the ten 64 x 4 groups of one resource block and
one symbol, ``dl_phase_counters`` reads 160 cycles of CNT_DL_GRAM, 428 of CNT_DL_FILTER and 412 of
CNT_PRECODE at D = 16, against table terms of 160, 560 and 640 (1,560 admitted). CNT_PRECODE of the
16 x 8 job with S = 3 exceeds its precoding term by 6 cycles at D = 16 and 10 at D = 4, within the
gate allowance. In ``d4_dl_fold_abort`` the first norm beat of group 1 leaves 46 cycles after its
command at L = 3 and 60 at L = 9, and 19 and 25 aborts were written before it. Of the 16 retries of
``d4_dl_fold_retry``, 7 followed a norm pass, 1 a write pass, 4 a precoding command, 3 another
retry and 1 a Gram pass, at seeds 1 to 3 alike.

``reset_first_cycle`` first failed at both sizes. In the cycle in which ``i_rst_n`` is first
sampled low after running, the sample managers drove ``bready`` and ``rready``, and in some resets
at D = 16 also ``wvalid`` of manager 0, from registers that reset only at that edge, while the
interface chapter (Reset) has every ``valid``, ``bready`` and ``rready`` low while ``i_rst_n`` is
low. The sample managers now gate these outputs with ``i_rst_n``, as the descriptor manager and
the register file already did, and the checker holds every reset cycle in every test.

The reference uplink job gives the following cycle counts. JOB_CYCLES is read from the block, and
the testbench counts from the end of the RING_HEAD write to the interrupt. The outputs, records and
status match the model bit for bit in every run.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - JOB_CYCLES
     - Testbench count
   * - ``ul_full``
     - 1
     - 101,202
     - 101,311
   * - ``ul_full``
     - 2
     - 101,550
     - 101,623
   * - ``ul_full``
     - 3
     - 101,548
     - 101,629
   * - ``ul_full``
     - 4
     - 101,441
     - 101,659
   * - ``ul_full``
     - 5
     - 101,498
     - 101,635
   * - ``ul_full_backpressure``
     - 1
     - 126,223
     - 126,332
   * - ``ul_full_backpressure``
     - 2
     - 125,685
     - 125,757
   * - ``ul_full_backpressure``
     - 3
     - 126,226
     - 126,307
   * - ``ul_full_backpressure``
     - 4
     - 125,563
     - 125,782
   * - ``ul_full_backpressure``
     - 5
     - 125,543
     - 125,683

Under latency alone the job finishes within the target of 110,592 cycles with about 8% to spare.
With the default backpressure added (ready and valid on 70% of cycles), which limits each sample
manager to 0.7 beats per cycle, it takes about 14% more than the target.

Coverage
--------

``make coverage`` measures the RTL's line and branch coverage and the test plan's cover points
over the two top-level lists, ``tb`` at D = 16 (with ``sinr_rtl``) and ``tb4`` at D = 4. The
top-level testbench is built with ``--coverage-line --coverage-user`` and the exclusion file
``dv/coverage/exclude.vlt``, so every test run writes its counts (Cover points). The target then
runs ``scripts/coverage.sh``, which merges the files with ``verilator_coverage``, writes
``build/coverage/summary.txt`` and annotated sources in ``build/coverage/annotated`` (a line with
an unhit point is marked ``%000000``), and fails when:

* line or branch coverage is below 90%, each counted on its own;
* a bin of a cover group is not hit (the unhit bins are listed);
* a build has no coverage file, or the summary holds no figure of a type.

Given together with ``test``, the target waits for it and reads the files of its runs, as CI
does. Every coverage file in the two log folders counts, including those of earlier runs of
other tests or seeds, so a build folder that is reused should be cleaned first. Given alone, the
target deletes the coverage files of the two lists and runs the suites ``tb`` and ``tb4`` first. The unit benches are not counted, because Verilator keys a point by its
hierarchy, so a point of a unit bench would be a second point of the same line rather than a hit
of the first.

Verilator's line points are statement blocks, and its branch points are the arms of conditions
(``if`` and ``?:``). A point belongs to a page named after the module and its parameter
values, so the modules whose parameters follow D (the array, the scheduler and the job queue)
would count every line twice, once per build. The script drops the parameter part of the page
name before the merge. A point then counts as hit when either build hits it, and lines that only
one array size uses need no exclusion.

Exclusions
~~~~~~~~~~

Every exclusion is in ``dv/coverage/exclude.vlt`` with its reason. The line ranges follow the
RTL, so a change to one of the files below must be checked against the list.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Reason
   * - ``dv/``, the simulator's ``verilated_std.sv``
     - Only the RTL is measured.
   * - ``sq_ram_1r1w.sv`` and ``sq_ram_sp.sv``, macro selection functions
     - Called only in the layout build (``SQ_ASAP7_MACROS``).
   * - ``sq_jobq_cost.sv``, the cost table functions
     - Evaluated at elaboration into localparams.
   * - Functions whose branches end in ``return`` (``sq_fpu.sv``, ``sq_post_factor.sv``,
       ``sq_post_scale.sv``, ``sq_cvt_load.sv``, ``sq_array_drain.sv``)
     - Verilator 5.052 does not count a point whose block leaves the function through a
       ``return``. A small example in which every branch ran read 0 on each of them, and the same
       function written with a result variable counted correctly.
   * - ``default`` of the state machines in ``sq_jobq.sv`` (two), ``sq_cvt_load.sv`` and
       ``sq_post_record.sv``
     - The case lists every state, and the state is reset, so no state reaches the default.

Results
~~~~~~~

Figures of ``make coverage`` at seed 1, with the lists of ``run.sh`` (71 runs at D = 16 including
``sinr_rtl``, 39 at D = 4). Every test passed. ``err_record_last`` and ``err_desc_discarded`` were
added to the list after the full run and were run alone on the same build, and
``scripts/coverage.sh`` then merged all the files. The points are counted after the exclusions.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - D = 16
     - D = 4
     - Merged
   * - Line points
     - 90%
     - 1,155 of 1,191 (97.0%)
     - 1,165 of 1,191 (97.8%)
     - 1,176 of 1,191 (98.7%)
   * - Branch points
     - 90%
     - 1,607 of 1,728 (93.0%)
     - 1,639 of 1,728 (94.8%)
     - 1,690 of 1,728 (97.8%)
   * - Cover bins
     - every bin
     - not counted alone
     - not counted alone
     - 246 of 246

Before the tests ``ul_mmse_retry`` to ``err_desc_discarded`` of the test plan were added, 233 of
the 271 bins of the earlier groups were hit. Of the 38 others, 26 left the plan (Cover points)
and the new tests hit the remaining 12. ``dl_desc_invalid`` reaches the failing arm of the
downlink layer check, and ``err_desc_discarded`` a descriptor discarded while its read is
outstanding, which no test had reached.

The 15 line points and 38 branch points that stay unhit fall into these groups:

* Infinities, NaNs and saturation in the conversions (``sq_cvt_f2fix``, ``sq_cvt_fix2f``,
  ``sq_cvt_coef``, ``sq_fp_recip``, ``sq_fp_rsqrt``). The samples and channels are Q1.15, so
  these values do not arise from the inputs of a job.
* Range checks in ``sq_array_stage``, ``sq_array_drain`` and ``sq_array_coef`` whose failing arm
  neither array size takes.
* Events inside a window of a few cycles: a termination while a record is read for
  ``sq_post_record``, a record write error reported after the end of the job (``sq_jobq``,
  which ``err_record_last`` aims at without reaching), and the last write of a group after an
  empty flush in ``sq_post_pack``.
* A read served from the landing queue of ``sq_hbuf`` before the bank write, a retry header
  waiting for the operator in ``sq_cvt_load``, and stall arms of the scheduler and the
  Gauss-Jordan engine.

The annotated sources in ``build/coverage/annotated`` mark each of them.

Line coverage makes the top-level testbench slower to build and to run. Measured at D = 16 with
the same sources on a shared 8-core machine (load average about 25), in CPU seconds, with
verilation and compile together:

.. list-table::
   :header-rows: 1

   * - Build
     - Compile
     - ``ul_full``
     - ``dl_budget``
   * - ``--coverage-user``
     - 209
     - 10.9
     - 23.1
   * - ``--coverage-user --coverage-line``
     - 305
     - 16.1
     - 30.9

The two runs of each test were started together, one on each build. ``scripts/coverage.sh``
itself takes about 8 seconds. ``make coverage`` alone, which rebuilt the D = 4 simulator and ran
both lists with ``JOBS=2 TEST_PARALLEL=2``, took 871 seconds. A mutant copy still generates the
same C++ as the tree outside the mutated lines: for M18, 2 of the 124 generated files of the
instrumented testbench differed, as 2 of 113 did before. The mutant rows were not run with the
instrumented build, because the compiler cache is not installed on the machine where this was
measured.

Formal proofs
-------------

``make formal`` runs four SymbiYosys proofs with ``dv/formal/run.sh``. Each proof is a ``mode
prove`` run with the ``smtbmc`` engine and Bitwuzla, so the base case and the induction step
both have to pass and the property then holds in every state reachable from reset. The design is
read with ``read_slang`` and both ``SYNTHESIS`` and ``FORMAL`` defined, which leaves the
simulation assertions out and compiles the ``FORMAL`` blocks at the end of the modules. Every
property is an immediate or one-expression clocked assertion over helper registers, because the
proof flow takes no implication or delay. Proof-only helpers and assumptions sit in those blocks
or in the wrapper of the proof. The target needs sby, Yosys and Bitwuzla on the PATH. A missing
tool, and a proof that fails, stays undecided, times out after 900 seconds or cannot run, fail
the target. Each proof prints one line with its verdict, depth and time, and the run ends with
``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 14 30 26 10 20

   * - Proof
     - Design
     - Sizes
     - Depth
     - Files
   * - ownership
     - ``sq_sched`` with ``sq_array_seq`` and the operand line of ``sq_array``
     - D = 4
     - 4
     - ``dv/array/sq_sched.sby``, ``sq_sched_prove.sv``
   * - admission
     - ``sq_jobq_cost``, every input free
     - D = 16
     - 3
     - ``dv/jobq/sq_jobq_cost.sby``, ``sq_jobq_cost_prove.sv``
   * - tag order
     - ``sq_gj`` with abstract slots and datapath
     - 8 slots, 2 lanes
     - 4
     - ``dv/formal/sq_gj.sby``, ``sq_gj_prove.sv``, ``sq_gj_slot_abs.sv``, ``sq_gj_stubs.sv``
   * - records
     - ``sq_post_record``, every input free
     - 16 table entries, 16 layers
     - 4
     - ``dv/formal/sq_post_record.sby``, ``sq_post_record_prove.sv``

Every wrapper assumes that the proof starts in reset. The depth is the length of the induction
window. A proof by induction covers every reachable state, so no bound on the job length or the
number of groups applies. The induction step passes at these depths with the strengthening
assertions listed below, which are proved together with the properties.

Ownership
~~~~~~~~~

The scheduler feeds the array sequencer through the command handshake, and the completions that
``sq_sched`` sees come from the sequencer's operations through a copy of the operand line of
``sq_array`` (``sq_array_delay``, ``OP_TAP`` stages). The owner is the sequencer's ``o_owner``,
as in ``sq_array``. The array counts as idle when the sequencer is not busy, no operation is in
the operand line and a free input for the drain is high, because the drain can only make the
array idle later. The fetch, retry, matrix-free, coefficient and output-credit inputs and the
idle flags of the other units are free. The job queue starts a job only while ``o_idle`` is
high and changes the job register only then.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``formal_one_owner`` (``sq_sched``)
     - At most one phase loads the command register in a cycle, the command held for the array
       belongs to the running job's direction, and an open window holds a downlink precoding
       command.
   * - ``owner_is_issuing_phase``
     - When the array issues an operation, the owner it reports is the phase of that operation.
   * - ``one_command_until_its_end``
     - Once a command has issued an operation, every operation up to its last one belongs to the
       same command (phase, group, epoch and retry flag), so no second command issues in between.
   * - ``open_is_active``
     - Strengthening assertion. The open command is the sequencer's active command.

The sequencer at D = 4 is the smallest array size that is built. It has one queued and one
active command at any size, and D changes only the number of folds and slots of a command,
which the properties do not count.

``owner_in_direction`` in ``sq_sched`` (the array's owner is idle or a phase of the running
job's direction) is not proved. With completions, retries and coefficient returns free, the
induction step fails on a state in which a command of the previous job is still in the sequencer
when the next job of the other direction starts. Ruling that out needs a model of the group
stages of the retry path and of the coefficient returns, which the proof does not have. The
property stays a simulation assertion.

Admission
~~~~~~~~~

``formal_decision_consistent`` says that a held decision that is not a refusal has both ``10 *
sum`` within ``9 * SLOT_LEN``, and ``formal_sums_never_over_budget`` says the same of the
committed slot sums (job queue chapter, Admission). The sums include the retry term of the
allowance. The proof runs the product size with every input free.

Tag order
~~~~~~~~~

The proof runs ``sq_gj`` with its own pointers, arbiters, pipes and read-out sequencer
(``sq_gj_rdout``). ``sq_gj_slot_abs.sv`` replaces the slot by a module of the same name and
ports, whose free, reload, done, fail, retry and read states move exactly as in the real slot.
Loading, pivot search, normalization and elimination are one working state that may end in any
cycle, in done with either zero flag or, for a first attempt, in fail. Every outcome sequence of
a real slot is one of these, so a property proved with the abstract slot holds for the real one.
The storage, the magnitude units, the lanes and the pivot unit (``sq_gj_stubs.sv``) keep their
ports and drive free outputs, which the abstract slot does not read.

The sequencer sends first attempts in tag order, from any tag when the engine is empty
(``headers_in_order``), a first header only to a free slot and a retry header only to the slot
that waits for it with that slot's tag (``header_kind``). Jobs start only on an empty engine,
and the job's ``retry_max`` holds while the engine is not empty (``job_held``), because the job
queue loads refused descriptors only between jobs.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Meaning
   * - ``formal_retire_in_tag_order``
     - A retirement after the first one carries the tag after the last retired tag.
   * - ``formal_retire_none_skipped``
     - Every slot that holds a group lies within eight tags at or after the retirement pointer.
   * - ``formal_outcome_in_tag_order``
     - First outcomes are taken in tag order.
   * - ``formal_outcome_none_skipped``
     - The first-outcome pointer never passes an undecided first attempt.
   * - ``formal_retire_after_outcome``
     - A group retires only after its first outcome was taken.
   * - ``formal_grants_within_allowance``, ``formal_grants_within_job``
     - Retries granted in a job never exceed its ``retry_max``.
   * - ``formal_retries_within_grants``
     - Retry requests never exceed the grants.
   * - ``formal_grants_counted``, ``formal_retry_slot_waits``, ``formal_live_window``,
       ``formal_one_read``, ``formal_outcome_pointer``, and in ``sq_gj_rdout``
       ``formal_idle_empty``, ``formal_one_final``, ``formal_queue_count``
     - Strengthening assertions. Grants equal requests plus slots waiting for their retry, and
       live tags fill the window from the retirement pointer to the last header once each, with
       the first-outcome pointer between the decided and the undecided ones. One slot is read at
       a time, and the read-out holds its last element exactly once.

The slot count is the package constant ``MAT_SLOTS`` and not a parameter of ``sq_gj``, so the
proof runs the product's eight slots. Two lanes is the smallest lane count the parameter
allows, because one lane leaves the lane index without bits. The lane count sets only how the
datapath and the read-out address spread over the banks, and the tag pointers, the allowance
and the read-out handshake do not depend on it. The tags are the product's 8 bits, so the
window wraps as in the product.

Records
~~~~~~~

``sq_post_record`` runs with its product parameters and every input free. Jobs start only after
the previous job has ended, the job register holds while a job runs, and a record response
answers a record that was sent and not yet answered.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Meaning
   * - ``formal_records_in_order``
     - Every record request that is taken is for the group equal to the number of records sent
       in the job, and below the group count.
   * - ``formal_records_complete``
     - When the job ends, exactly one record has been sent for every group.
   * - ``formal_records_counted``
     - Strengthening assertion. The group pointer equals the records sent plus a record held in
       the request register, responses never exceed records, and no record is built outside a
       job.

The properties hold for any sequence of ``i_term`` and ``i_flush_done``, so they cover the
termination records after an abort. A record that was already requested still goes out, and
termination records continue from the next group. The table size and the layer count select
only inputs, which are free. The properties say nothing about progress. A job that never
receives its last record response never ends, and the testbenches check that every job ends.

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

``dv/tb/sq_tb_props.sv`` holds every proved property again as a concurrent assertion with its
own helper registers. Its modules are bound into the units, so every top-level test at D = 16
and at D = 4 checks them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Proof property
     - Concurrent assertion (bound module)
   * - ``formal_one_owner``
     - ``owner_one_command``, ``owner_command_in_direction``, ``owner_window_precode``
       (``sq_tb_owner_props`` in ``sq_sched``)
   * - ``owner_is_issuing_phase``, ``one_command_until_its_end``
     - The same names (``sq_tb_seq_props`` in ``sq_array_seq``)
   * - ``formal_decision_consistent``, ``formal_sums_never_over_budget``
     - ``admission_decision_fits``, ``admission_slot_fits`` (``sq_tb_admission_props`` in
       ``sq_jobq_cost``)
   * - ``formal_retire_in_tag_order``, ``formal_retire_none_skipped``
     - ``gj_retire_in_tag_order``, ``gj_retire_none_skipped`` (``sq_tb_gj_props`` in ``sq_gj``)
   * - ``formal_outcome_in_tag_order``, ``formal_outcome_none_skipped``,
       ``formal_retire_after_outcome``
     - ``gj_outcome_in_tag_order``, ``gj_outcome_none_skipped``, ``gj_retire_after_outcome``
   * - ``formal_grants_within_allowance``, ``formal_retries_within_grants``
     - ``gj_retries_within_allowance`` (retry requests of the job within its ``retry_max``)
   * - ``formal_records_in_order``, ``formal_records_complete``
     - ``record_for_next_group``, ``record_every_group`` (``sq_tb_record_props`` in
       ``sq_post_record``)

The order checks keep their own copy of the last tag and count, and the checks that no group is
skipped compare the live slots with the engine's own pointers, as the proofs do. The retry check
counts accepted retry requests, which never exceed the grants of the proof. Every
test of the ``ci`` list at D = 16 (60 tests) and of the ``d4`` list at D = 4 (39 tests) passed
with these assertions bound (``bash dv/tb/run.sh ci``, and ``run.sh`` with the ``d4`` names on
a D = 4 build).

Planted faults
~~~~~~~~~~~~~~

Each proof was run on a copy of the tree with one planted fault, and none of them was proved.
The run that fails a proof in ``make formal`` is the same ``mode prove`` run, so any fault that
stops the induction fails the target. A ``mode bmc`` run of the same copy found a trace from reset
for three of them.

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Fault (copy only)
     - Proof
     - Result
   * - The sequencer issues the queued command while another is active
     - ownership
     - Induction fails, trace from reset at step 7 on ``one_command_until_its_end``
   * - The refusal compares ``9 * sum`` instead of ``10 * sum``
     - admission
     - Induction fails, trace from reset at step 10 on ``formal_decision_consistent``
   * - The retirement pointer steps by two tags
     - tag order
     - Induction fails on ``formal_retire_none_skipped`` and ``formal_live_window``. The bounded
       run found no trace within 9 steps in ten minutes and was stopped, because a retirement
       from reset takes longer.
   * - The record group pointer steps by two groups
     - records
     - Induction fails, trace from reset at step 6 on ``formal_records_counted``

The concurrent assertions were checked the same way, on one copy with each fault behind a plus
argument, so that one build served every fault. Without the plus argument the copy passed
``smoke``. With ``+verilator+error+limit`` raised, so that one failing assertion does not hide
another, every fault made the test fail and the bound assertion named below fired.

.. list-table::
   :header-rows: 1
   :widths: 46 20 34

   * - Fault (copy only)
     - Test
     - Bound assertion, first cycle
   * - A detection pass is loaded while a filter command is also picked
     - ``ul_random``
     - ``owner_one_command``, 17,777
   * - A downlink Gram command is loaded with the uplink phase
     - ``dl_smoke``
     - ``owner_command_in_direction``, 135
   * - An uplink detection pass opens a plane window
     - ``ul_antennas``
     - ``owner_window_precode``, 6,651
   * - The queued command takes the issue slot while another is active
     - ``smoke``
     - ``one_command_until_its_end``, 303
   * - The owner reports the queued command's phase
     - ``dl_smoke``
     - ``owner_is_issuing_phase``, 1,151
   * - The refusal compares ``9 * sum``
     - ``case_descriptors``
     - ``admission_decision_fits``, 24,411, ``admission_slot_fits``, 25,857
   * - The retirement pointer steps by two tags
     - ``smoke``
     - ``gj_retire_none_skipped``, 863
   * - Retirement ignores the tag pointer
     - ``ul_singular_batch``
     - ``gj_retire_in_tag_order``, 3,101, and ``gj_retire_none_skipped``
   * - The first outcome ignores the tag pointer
     - ``ul_retry_allowance``
     - ``gj_outcome_none_skipped``, 1,077, ``gj_outcome_in_tag_order``, 1,111
   * - Retirement does not wait for the first outcome
     - ``smoke``
     - ``gj_retire_after_outcome``, 699
   * - The allowance admits one retry more
     - ``ul_retry_allowance``
     - ``gj_retries_within_allowance``, 1,559
   * - The record group pointer steps by two groups
     - ``ul_groups``
     - ``record_for_next_group``, 2,437
   * - The job ends one response early
     - ``ul_groups``
     - ``record_every_group``, 2,881

``admission`` and ``admission_slot`` passed with the ``9 * sum`` fault, because no job of theirs
lands between nine and ten tenths of the slot. ``smoke`` hung without a failing assertion with
the record fault, because its job has two groups and no record for a wrong group was sent, and
it passed with the window fault, because a job of 8 antennas has one plane.

Run time
~~~~~~~~

``make formal`` took 81 seconds wall-clock and 68 CPU seconds, while other builds and runs
shared the 8-core machine (load average 23 to 28). The proofs run one after another, and each
uses two processes, one for the base case and one for the induction step.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Proof
     - Depth
     - Seconds, wall
     - Engine
   * - ownership
     - 4
     - 7
     - ``smtbmc bitwuzla``
   * - admission
     - 3
     - 9
     - ``smtbmc bitwuzla``
   * - tag order
     - 4
     - 62
     - ``smtbmc bitwuzla``
   * - records
     - 4
     - 3
     - ``smtbmc bitwuzla``

Mutants
-------

``dv/mutants/table.tsv`` holds 30 one-line RTL faults. They are deliberate test bugs, applied
only to copies of the tree, never to the product. ``scripts/mutants.py draw`` picked their lines
once with ``shuf`` from a fixed random source, 15 in control logic and 15 in datapath logic across
the units, and took each fault from a fixed list of operators. The table was committed before any
run. A later draw only adds rows, and a row leaves the table only if its mutant does not build or
its line is gone.

``make mutants`` applies every row to a copy of the tree and checks that the copy still builds
with Verilator. It then runs the row's test against the copy or, when the row has an entry in the
``proof`` column, proves the copy equivalent to the tree. The ``test`` column is normally the
unit's own testbench (the top-level suite for the array and the scheduler). A row whose test was
replaced by a narrower one still runs whenever its unit's suite is selected with ``--tests``.
A mutant counts as killed only when a simulation ran and a check, assertion or the cycle watchdog
failed. A testbench that did not build or a wall-clock time-out is no kill. Every run script
prints a line starting with ``build failed`` when its testbench does not build, and such a run
counts as no verdict. A line is found by its old text when it has moved, and the run names the
rows whose statements moved. ``python3 scripts/mutants.py check`` lists every row whose old text
is not at its line, and ``--fix`` writes the new line of a row whose statement only moved.

.. code-block:: sh

   python3 scripts/mutants.py run --tests tb fpu gj --ids M07 M19 --parallel 2

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A mutant that cannot change behaviour is proved equivalent with eqy instead of being tested. The
``proof`` column names the module that holds the mutated line and its parameters, which are the
product values. The tree is the gold design and the mutated copy is the gate design. Both are read
with ``read_slang`` and ``SYNTHESIS`` defined, which leaves the assertions out, and unpacked arrays
are kept as flops. Every module instantiated below the named one is the same on both sides and is
kept as a black box whose ports are matched cut points. Eqy splits the design at the signals
that match by name and proves every partition with its ``sby`` strategy (SMT k-induction with
Yices, depth 5, 300 seconds per partition). A partition that is not proved, a proof that cannot
run and a missing ``eqy`` each fail ``make mutants``.

The flow was checked on variants that are known to differ and are not in the table. A wider
shift in M19's line, an inverted stage of the M23 pipeline and a stage skipped in it all failed
their proofs, and a deleted slot in M25's loop stopped eqy before the proof.

The mutated copy is read with slang's ``index-oob`` error demoted to a warning. A constant index past
the end of an array is legal SystemVerilog (a read returns X and a write is dropped), and
Verilator accepts it with a warning, but slang rejects it. M24 and M25 would therefore also fail
the slang step of ``make lint``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Mutant
     - Outcome
     - Test or proof
   * - M01
     - killed
     - ``jobq``
   * - M02
     - killed
     - ``gj``
   * - M03
     - killed
     - ``jobq``
   * - M04
     - killed
     - ``jobq``
   * - M05
     - killed
     - ``post``
   * - M06
     - killed
     - ``cvt``
   * - M07
     - killed
     - ``sched_rate``
   * - M08
     - killed
     - ``jobq``
   * - M09
     - survives, known issue (equivalent by reading, proof undecided)
     - ``post``
   * - M10
     - killed
     - ``tb``
   * - M11
     - killed
     - ``jobq``
   * - M12
     - killed
     - ``post``
   * - M13
     - killed
     - ``cvt``
   * - M14
     - killed
     - ``post`` (termination records wait for the end of the flush)
   * - M15
     - killed
     - ``gj``
   * - M16
     - killed
     - ``fpu``
   * - M17
     - killed
     - ``cvt`` (idle check of the conversion unit, line moved to 671)
   * - M18
     - killed
     - ``tb``
   * - M19
     - proved equivalent
     - ``sq_array_seq`` at D = 16
   * - M20
     - killed
     - ``tb``
   * - M21
     - killed
     - ``tb``
   * - M22
     - killed
     - ``tb``
   * - M23
     - proved equivalent
     - ``sq_fp_rsqrt``
   * - M24
     - proved equivalent
     - ``sq_gj`` with four lanes
   * - M25
     - proved equivalent
     - ``sq_gj_store`` with four lanes
   * - M26
     - killed
     - ``jobq``
   * - M27
     - killed
     - ``jobq``
   * - M28
     - killed
     - ``cvt``
   * - M29
     - killed
     - ``gj``
   * - M30
     - killed
     - ``jobq``

The 22 kills other than M07 come from the last full run of ``make mutants`` on the landed tree.
M07, M19, M23, M24 and M25 were run alone with
``python3 scripts/mutants.py run --tests tb fpu gj --ids M07 M19 M23 M24 M25 --parallel 2``.
M14 was run with ``python3 scripts/mutants.py run --tests cvt post --parallel 2``, and M09 and
M17 with ``python3 scripts/mutants.py run --tests post cvt --ids M09 M17 --parallel 2``. M17's line moved when the Gram store was reworked, and the row names its
new line. M09 writes ``mag2_meta_r`` one past its end in an extra loop step, which is dropped as
in M23, but an eqy proof of ``sq_post_factor`` stayed undecided on the partition
``ctx_reg_r`` after 300 seconds. An undecided proof is no pass, so M09 is waived as a survivor with that reason in the known
issues and runs against its test only. It is the only waived mutant.

The four proofs hold for these reasons:

* M19 widens the cast of ``rel >> 1`` to ``SMP_ADDR_W + 2`` bits. The sum is assigned to ``addr``,
  which is ``SMP_ADDR_W + 1`` bits wide, and an addition never carries into lower bits, so the
  stored address is the same.
* M23 adds a last loop step that writes ``half_hold_r[HALF_LAT]``, one past the end of the
  array. The write is dropped.
* M24 adds a fifth lane operator. It reads past the end of the lane operand arrays and drives
  ``lane_out_valid[LANES]`` and ``lane_y[LANES]``, which do not exist, so it has no load.
* M25 adds a ninth slot of register files. Their outputs would go to ``rdata[GJ_SLOTS]``, which
  does not exist, and a 3-bit slot number cannot select a ninth slot.

M07 loads the scheduler's command register only when it is empty and the array is ready. The
scheduler chapter (Array commands) loads a command whenever the register is empty or being
accepted, and a ready array therefore takes one command per cycle from the scheduler. The testbench ``tb_sched_rate``
(test ``sched_rate``, part of the array suite at D = 16 and D = 4) holds the array's ready low
while four channel blocks land and then keeps it high. It requires the four Gram passes to be
accepted in the first four ready cycles. The mutant hands over one command every second cycle
and needs eight. The real array takes a command at most every second cycle, and most commands
last four cycles or more. The lost cycle mostly hides behind the running pass. That is why the
mutant survived the top-level suite, whose reference job met its target.

Run time
~~~~~~~~

A proof took 22 to 137 seconds in the two runs so far, with eqy on two cores of a shared
machine. M25 is the shortest and M24 the longest. ``sched_rate`` builds two small simulators.
M07 and M19 no longer build and run the top-level suite, whose simulator alone takes 2 to 5
minutes to build.

A top-level mutant usually makes many tests hang until the cycle watchdog stops them, so the
whole suite runs much longer against a mutant than against the product. With two simulations
in parallel it took 444 seconds against M10 (27 of 34 tests failed) and 376 seconds against M18
(33 failed). The ``focus`` column therefore lists two quick tests of the top-level suite that
failed in such a full run. They run first, against the same simulator build, and a kill there
ends the row. Any other outcome runs the whole suite, so the focus can only shorten a run and
never changes a verdict, because every test runs on a fixed seed. Every top-level row has a
focus pair. The pairs of M20, M21 and M22 come from full runs against those mutants: M20 stops
every test on the scheduler's channel credit assertion (``smoke`` at cycle 263), M21 corrupts
layer 1 of the uplink outputs (``ul_phase_counters`` at cycle 5,279) and M22 the first output of
nearly every uplink job (``smoke`` at cycle 1,073). Only the top-level suite can run named
tests.

CI
--

``.ci/run`` installs ``make``, ``g++`` and ``ccache`` with apt and ``numpy`` and ``softfloatpy``
with pip, fails if a tool of the image is missing, and runs the targets of the test command in
one make:

.. code-block:: sh

   make -j 4 --output-sync=target lint test elab coverage formal mutants

Nearly all of the run time is spent compiling testbenches, not in simulation. With ``-j 4``
make runs four targets at once. ``lint``, ``test``, ``elab-d4`` and ``formal`` start together, a
later target takes the slot that ``lint`` or an elaboration frees, and a target that reads what
``test`` writes waits for ``test``. ``elab-d16`` also waits for ``test``, because its peak memory
beside the compile jobs of ``test`` stopped one clean-clone run for lack of memory, and it then
runs beside ``coverage`` and ``mutants``. When ``test`` and ``mutants`` are given together, ``mutants``
waits for ``test``, so that every mutant copy finds the compiled testbenches of the tree in the
compiler cache. The run is therefore bounded by ``test`` followed by ``mutants``.

Both scripts start their longest suites or rows first. The array suite at D = 16 goes first,
because it builds its five benches one after another and takes longer than any other suite (505
seconds in the last clean-clone run). The other suites, timed one at a time, add up to 1,346
seconds of wall-clock time, about 450 seconds for each of the three remaining places. During the
first minutes up to twelve compile jobs of ``test`` share the eight cores with the two elaborations
and ``lint``. The parallelism is set by three make variables.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Variable
     - Default
     - Use
   * - ``TEST_PARALLEL``
     - 4
     - suites that ``scripts/run_tests.py`` runs at once
   * - ``MUTANT_PARALLEL``
     - 4
     - rows that ``scripts/mutants.py`` runs at once
   * - ``JOBS``
     - 3
     - compile jobs of each testbench build, and simulations at once in each top-level run

Elaboration check
~~~~~~~~~~~~~~~~~

``scripts/elab.sh`` runs Yosys with ``read_slang`` on ``rtl/sq_top.f`` (``elab-d16``) or
``rtl/sq_top_d4.f`` (``elab-d4``). ``read_slang`` flattens the design into the one module
``sq_top``, so the loop search of the ``check`` pass follows paths across module boundaries. After
``hierarchy -check``, ``proc`` and ``opt_clean`` the script fails on any latch cell (``$dlatch``,
``$adlatch``, ``$dlatchsr``) and writes the statistics of the design. It then prepares the netlist
and runs ``check -assert``, which fails on a combinational loop, on a net with more than one
driver and on a used net without a driver. A variable that is never assigned is not an undriven
net for Yosys, because ``read_slang`` gives it the value X. Verilator's UNDRIVEN warning in
``make lint`` reports it instead.

The ``check`` pass records one edge for every pair of connected input and output bits of a cell,
and it copies the cell's whole port for each edge. The time spent on a cell therefore grows with
the square of its width, and for an asynchronous memory read also with the address width.
By default ``read_slang`` turns the staging arrays of ``sq_array_stage`` into memories whose word is a whole
bank (``smp_r`` of 16,384 bits, ``flt_r`` of 8,192 bits and ``gram_r`` of 4,096 bits at D = 16).
Every read of a fixed bank becomes a read port of the whole word with a 32-bit constant address.
Since the stage selects the bank once per row, it reads ``smp_r[1]`` and ``smp_r[0]`` where it read
``smp_r[i_op.bank]``, and it has 113 such ports (64, 33 and 16). A profile of the pass (``perf``)
put 85 % of the samples in the copying of port signals. Counted in copied bits, these read ports
made 89 % of the work and the 6,144-bit multiplexers of ``sq_array_drain`` made 8 %.

The script therefore reads the design with ``--no-implicit-memories``, as the synthesis flow
does, so that every register array is elaborated as registers and multiplexers and no memory cell
is left. Mapping the memories after the front end instead (the first step below) was tried first.
With the in-place sample transpose of the present ``sq_array_stage`` it grew past 14 GB at D = 16
and was stopped, and in one clean-clone CI run the kernel stopped the D = 16 elaboration for lack
of memory. Before ``check`` the netlist is then changed in three steps. None of them changes the
driver, the users or the combinational paths of any bit. The latch check and the statistics are
taken before them.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Step
     - Yosys commands
     - Result
   * - Wide arrays
     - ``memory_collect``, ``memory_map`` of the memories of 1,024 bits or more per word,
       ``memory_unpack``
     - each word becomes a register and each read port a multiplexer tree on its address; with
       ``--no-implicit-memories`` no memory reaches this step in the present RTL
   * - Bitwise selects
     - ``bwmuxmap``, ``demuxmap``
     - ``$bwmux`` and ``$demux`` cells become AND, OR, NOT and comparison cells
   * - Cuts
     - ``techmap`` with ``scripts/elab_cuts.v``
     - ``$mux``, ``$and``, ``$or``, ``$xor``, ``$xnor`` and ``$not`` cells wider than 64 bits
       are halved until no piece is wider

``make elab-faults`` (``scripts/elab_faults.py``) shows that the check still fails where it must.
It runs the script on the rows of ``dv/tests/cases/elab/faults.tsv``. A product row edits one
line of a copy of ``rtl/`` and runs at both sizes. A case row elaborates a small design of that
folder whose arrays and multiplexers are wide enough to go through the steps above. A row passes
only when the script fails with the expected message, or passes where the row expects a clean
design.

.. list-table:: ``make elab-faults``
   :header-rows: 1
   :widths: 8 62 30

   * - Row
     - Fault
     - Result
   * - E01
     - latch: ``o_irq`` of ``sq_csr`` assigned in an ``always_latch`` block
     - caught at D = 16 and D = 4
   * - E02
     - loop across ``sq_top`` and ``sq_csr``: the reset input of ``u_csr`` is ANDed with
       ``o_pready``, which ``sq_csr`` forms from that input
     - caught at D = 16 and D = 4
   * - E03
     - undriven: ``i_read_starved`` of ``u_csr`` left open
     - caught at D = 16 and D = 4
   * - E04
     - multiply driven: ``o_idle`` of ``u_post`` connected to ``dma_idle``, which ``u_dma``
       drives
     - caught at D = 16 and D = 4
   * - E05
     - loop through a register array of two 2,048-bit words, read at an index taken from its
       own read word
     - caught
   * - E06
     - loop through a 2,048-bit multiplexer whose select is one of its output bits
     - caught
   * - E07
     - undriven input bit of a 2,048-bit multiplexer
     - caught
   * - E08
     - second driver on an output bit of a 2,048-bit multiplexer
     - caught
   * - E09
     - none (wide arrays read at fixed and registered indices, wide multiplexers)
     - passes

Each product row reported exactly its one problem. The case rows take a few seconds each, and a
product row takes as long as the elaboration of its size.

The elaboration was timed with ``/usr/bin/time`` on the same tree with the previous and the present
script, while other synthesis runs and builds shared the 8-core machine (load average 19 to 25).
The "after" columns are ``make elab-d16`` and ``make elab-d4``, run side by side. The "before"
columns ran the previous script, at D = 16 with one more ``write_rtlil`` and ``stat`` ahead of the
``check`` pass. That run was stopped after 70 minutes, still in the ``check`` pass.

.. list-table:: Elaboration (seconds, peak memory in GB)
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Target
     - Before, wall
     - Before, CPU
     - Before, memory
     - After, wall
     - After, CPU
     - After, memory
   * - ``elab-d16``
     - more than 4,190
     - more than 1,966
     - 3.6
     - 512
     - 548
     - 7.3
   * - ``elab-d4``
     - 876
     - 379
     - 1.3
     - 135
     - 143
     - 2.7

These "after" figures are those of the memory mapping, measured before the in-place sample
transpose of ``sq_array_stage``. The present script, which reads arrays as registers, took 1,622
seconds at D = 16 and 1,650 at D = 4 in the last clean-clone run (Measured run time). The mapped
arrays added about four million wire bits at D = 16, which doubled the peak memory. One
``elab-faults`` row at D = 16 (E03) was stopped by the kernel for lack of memory while three other
D = 16 elaborations ran on the machine, and it passed when run again.

Builds
~~~~~~

The generated C++ is compiled with ``-O1``, and the setup code that runs once with ``-O0``
(``OPT_FAST``, ``OPT_SLOW`` and ``OPT_GLOBAL`` of Verilator's makefile, set in ``dv/tb/Makefile``
and ``dv/build_options.sh``). These options were measured on the top-level testbench at D = 16,
on two cores, in CPU seconds:

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Options
     - Compile
     - ``ul_full``
     - ``dl_budget``
   * - ``-O2``
     - 298
     - 5.8
     - 12.0
   * - ``-O2``, setup ``-O0``
     - 271
     - 6.0
     - 12.8
   * - ``-O1``, setup ``-O0``
     - 142
     - 6.9
     - 12.6
   * - ``-O0``
     - 75
     - 76.3
     - not run

``-O0`` makes ``ul_full`` eleven times slower, so it is not used. For the unit benches ``-O1``
is about as fast to compile as Verilator's default ``-Os`` (``tb_array`` at D = 16 in 73 CPU
seconds against 78).

Verilator joins the generated files into as many compile units as it has jobs, unless
``--output-groups`` fixes the number. It is fixed (four for the top-level testbench, two for the
unit benches), so the generated C++ does not depend on ``JOBS``. Compiling each of the 89 files of
the top-level testbench on its own was much slower and was stopped.

When ccache is installed, the Makefile runs every compile through it (``OBJCACHE``) with the
cache in ``build/ccache``. The scripts name the sources relative to the tree, so a mutant copy
generates the same C++ as the tree except where its line changes code. For M18, 2 of the 113
generated files of the top-level testbench differed from the tree's, and the Verilator runtime is
compiled once for each set of flags. A top-level mutant row therefore compiles one or two units
instead of the whole testbench.

``--x-assign fast`` is not used, because it changes the values that X assignments take and so
the draws of every run. Every build keeps ``--x-assign unique --x-initial unique``. Each suite
builds the reference model library in its own folder, which takes about a second, so that
suites running at once never write the same files.

Measured run time
~~~~~~~~~~~~~~~~~

Each step was timed on two cores with ``JOBS=2``, one suite
(``scripts/run_tests.py --parallel 1``) or one mutant (``scripts/mutants.py run --ids``) at a
time, while other builds and layout runs shared the 8-core machine (load average 12 to 24). The
wall-clock figures therefore vary with the load, and the CPU seconds of all processes of a step
are the better comparison. The "before" columns use the earlier build (top-level testbench at
``-O2``, file groups following the job count, no compiler cache, no focus pairs for M20 to M22),
the "after" columns the present one, with ``make test`` starting from an empty cache.

.. list-table:: Steps (seconds)
   :header-rows: 1
   :widths: 16 24 15 15 15 15

   * - Step
     - Measured with
     - Before, wall
     - Before, CPU
     - After, wall
     - After, CPU
   * - lint
     - ``make lint``
     - 28
     - not recorded
     - 103
     - 24
   * - test
     - ``make test``
     - 2,631
     - 2,171
     - 1,693
     - 1,319
   * - elab
     - ``make elab``
     - 1,444
     - 758
     - unchanged
     - unchanged
   * - mutants
     - ``make mutants``
     - 4,437
     - 4,234
     - 2,102
     - 1,711

.. list-table:: ``make test``, one suite at a time (seconds)
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Suite
     - Before, wall
     - Before, CPU
     - After, wall
     - After, CPU
   * - ``tb``
     - 553
     - 403
     - 285
     - 247
   * - ``tb4``
     - 273
     - 336
     - 196
     - 163
   * - ``array``
     - 309
     - 340
     - 346
     - 251
   * - ``array4``
     - 134
     - 159
     - 124
     - 112
   * - ``post``
     - 701
     - 220
     - 224
     - 140
   * - ``cvt``
     - 125
     - 157
     - 115
     - 96
   * - ``jobq``
     - 118
     - 141
     - 41
     - 58
   * - ``dma``
     - 85
     - 114
     - 110
     - 74
   * - ``sched_dl``
     - 112
     - 130
     - 93
     - 55
   * - ``gj``
     - 97
     - 88
     - 61
     - 58
   * - ``fpu``
     - 70
     - 59
     - 43
     - 44
   * - ``model``
     - 46
     - 21
     - 46
     - 18
   * - ``sinr``
     - 8
     - 4
     - 8
     - 3
   * - all
     - 2,631
     - 2,171
     - 1,693
     - 1,319

.. list-table:: ``make mutants``, one row at a time (seconds)
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Rows
     - Before, wall
     - Before, CPU
     - After, wall
     - After, CPU
   * - top-level rows (5)
     - 1,544
     - 1,142
     - 557
     - 293
   * - unit testbench rows (21)
     - 2,463
     - 2,684
     - 1,189
     - 1,039
   * - proofs (4)
     - 430
     - 409
     - 356
     - 380
   * - all 30 rows
     - 4,437
     - 4,234
     - 2,102
     - 1,711

The ``lint`` and ``elab`` commands did not change between these columns, and the present
elaboration times are given under Elaboration check. The second ``lint`` figure was taken while
a full CI run shared the machine. M20 and M21 were timed before CPU time was recorded, so the
CPU sums of the top-level rows and of all rows leave them out (they took 294 and 316 seconds
wall-clock). The top-level rows now compile one or two units of the testbench and stop on their
focus pair, and the unit rows take their unchanged units from the cache. The proofs do not
compile C++ and take as long as before.

The last run of ``.ci/run`` on a clean clone of this tree with an empty HOME passed in 2,090
seconds on all 8 cores with the default parallelism, while no synthesis ran beside it. ``lint``
ran first beside the others. The start and end of each part are read from the files it wrote:

.. list-table:: ``.ci/run`` on a clean clone (seconds, wall-clock)
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Start
     - Time
   * - ``test`` (138 verdicts, all passed)
     - 24
     - 455
   * - ``formal`` (4 proved)
     - 24
     - 100
   * - ``coverage``
     - 479
     - 9
   * - ``mutants`` (29 killed or proved, M09 waived)
     - 479
     - 705
   * - ``elab-d4``
     - 24
     - 1,650
   * - ``elab-d16``
     - 479
     - 1,622
   * - whole run
     - 0
     - 2,090

``test``, ``coverage``, ``formal`` and ``mutants`` end after about 20 minutes, and the two
elaborations bound the run, above the half-hour aim. With the register arrays read as registers,
the cuts of ``scripts/elab_cuts.v`` take most of an elaboration (837 of the 1,650 seconds of
``elab-d4`` and 856 of the 1,622 seconds of ``elab-d16`` were spent in ``techmap``, against 258
seconds in the ``check`` pass of ``elab-d16``), because every array is now a tree of wide multiplexers and
the halving runs over the whole design once per level. Cutting each cell into 64-bit pieces in one
pass would need fewer passes but has not been tried.
