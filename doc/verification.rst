Verification
============

Expected values come from a transaction-level reference model written from the interface and
numerics chapters without reference to the RTL. Where the RTL and the model disagree, those
chapters decide which one is fixed.

Reference model
---------------

The model is C99 in ``dv/model``, linked into the top-level testbench over DPI-C and built as a
shared library for the Python scripts. It runs one descriptor at a time, reads its inputs through
a byte-read callback and passes every byte that the block writes for the job (outputs with their
padding layers, records, status word) to a byte-write callback. A byte that the block must not
write is never passed, so a testbench can compare the whole write footprint.

The model implements the field checks, admission with the slot sums and the retry charge, the
group loop and both signal chains of the numerics chapter bit for bit. The admission sums and
RETRY_MAX (reset value 511) are the only state kept between calls. The retry allowance is decided
in the group loop of a job, so the group functions always grant the retry. Bus transactions and
their order, bus errors with their BUS_ERROR and ABORTED records, abort, the register file, the
ring pointers and interrupts are left to the testbench.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Function
     - Use
   * - ``sq_model_run_job``
     - One descriptor against a memory image. Returns the status word, group count, OR of the
       record flags and the admission cost.
   * - ``sq_model_reset``, ``sq_model_set_retry_max``
     - Block reset, and RETRY_MAX (bits 8:0) for the jobs run or costed next.
   * - ``sq_model_cost``, ``sq_model_retry_cost``
     - Array and inversion cycles of a job with the retries that RETRY_MAX allows, without
       touching the sums, and the charge of one retry.
   * - ``sq_model_set_array_dim``, ``sq_model_dl_group_cost``, ``sq_model_dl_group_cycles``
     - The array size D that admission costs for (16 unless set), the admitted cycles of one
       downlink group at that size, and its array cycles at D = 16.
   * - ``sq_model_ul_filter``, ``sq_model_ul_detect``, ``sq_model_ul_record``
     - One uplink group from its channel to ``W``, the shifts and the record values, detection of
       one resource element, and the 128-byte record.
   * - ``sq_model_dl_filter``, ``sq_model_dl_precode``, ``sq_model_dl_record``
     - One downlink group through the norm pass, the column scale and the write pass to ``Wq``,
       precoding of one resource element, and the record.
   * - ``sq_model_stub_record``
     - The record of a group that did not run (BUS_ERROR or ABORTED).
   * - ``sq_model_gj``
     - The Gauss-Jordan inversion alone.
   * - ``sq_fadd``, ``sq_fsub``, ``sq_fmul``, ``sq_recip``, ``sq_rsqrt``, ``sq_fix2f``,
       ``sq_f2fix``
     - The binary32 operators on bit patterns.

Each binary32 operator flushes subnormal inputs, computes in double precision and applies the
numerics rules to the double result. Products, and sums below 2^-126, are exact in double
precision, and a larger sum cannot round differently twice, because 53 >= 2 * 24 + 2. The model
refuses to compile where ``FLT_EVAL_METHOD`` is not 0.

Self-checks
~~~~~~~~~~~

``make -C dv/model test`` runs the suites below. Each suite and the whole run end with
``N passed, N failed``, and the command fails on a failure, a crash or a suite without that line.

.. list-table::
   :header-rows: 1
   :widths: 20 64 16

   * - Suite
     - Content
     - Checks
   * - jobs (C)
     - Field checks, cost at the budget boundaries, admission at 90 % and one cycle over, slot
       sums, write footprint, record layout, a full uplink slot, and the retry allowance at
       RETRY_MAX 0 to 6.
     - 97
   * - downlink jobs (C)
     - Downlink footprint, values and record, group cost at L = 1 to 16 and N = 8, admission
       boundaries with and without the retry term, RETRY_MAX 1, and the group cost at D = 4.
     - 44
   * - binary32 (Python)
     - Every operator against softfloatpy (40,000 random pairs and all pairs of 28 special
       values), the seed tables, and the conversions against exact rational arithmetic.
     - 203,984
   * - Gauss-Jordan (Python)
     - Residual for n = 1 to 16 (Accuracy), bit-exact agreement with a second rendering on
       softfloatpy, and the zero result of a failed pivot.
     - 65
   * - numerics (Python)
     - All-zero channel, identical user columns at two levels 30 dB apart with and without retry
       loading, sigma^2 = 0, one layer, 8 x 8 ZF, Rayleigh channels 30 dB below nominal.
     - 15
   * - group rendering (Python)
     - Uplink groups bit for bit against a second rendering on softfloatpy, 40 random groups and
       every flag path.
     - 47
   * - downlink (Python)
     - The same for downlink groups (1 to 16 layers, layer levels up to 12 dB apart), then the
       double-precision checks of the precoder (Accuracy).
     - 304
   * - SINR accuracy (Python)
     - ``dv/scripts/sinr_accuracy.py`` at its defaults, one check per layer and draw.
     - 16,000
   * - committed cases (Python)
     - Every case file in ``dv/tests/cases/top`` run through the model against its status words.
     - 8

Note that two identical user columns under ZF are retried and then invert, because the retry
loading of 2^-7 of the largest diagonal makes the matrix regular.

Committed test cases
~~~~~~~~~~~~~~~~~~~~

``dv/scripts/gen_cases.py`` writes the top-level cases into ``dv/tests/cases/top`` from a fixed
seed, and ``--check`` reruns them through the model. A case file has one record per line:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Line
     - Meaning
   * - ``sq-case 1 <name>``
     - Format version and case name.
   * - ``regs <slot_len> <pivot_thresh> <retry_load> <mmse_floor> <ref_floor>``
     - Register values (hexadecimal) programmed before the first job.
   * - ``mem <address> <bytes>``
     - A 16-digit hexadecimal address and up to 64 bytes, lowest address first. Bytes not listed
       are 0.
   * - ``desc <bytes>``
     - One 64-byte descriptor, posted in file order into the next ring entry.
   * - ``status <word>``
     - The status word that the model writes for the descriptor above it.

Case data lies between 0x2_0000_0000 and 0x2_ffff_ffff, and other testbench buffers must lie
outside it. Jobs of one file run in order from a block reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``ul_condition``
     - MMSE 16 x 4 and ZF 32 x 8 groups with Gram condition numbers from 1 to 100.
   * - ``ul_identical_columns``
     - ZF 32 x 4, two groups with identical user columns 30 dB apart, then a normal group.
   * - ``ul_all_zero``
     - The same three channels, the middle one all zero, under ZF and MMSE.
   * - ``ul_square_8x8_zf``
     - 8 x 8 ZF at condition numbers 10 and 100.
   * - ``ul_layers_1``
     - 64 antennas, one layer, G = 2 with a partial last group.
   * - ``ul_mmse_sigma2_zero``
     - 64 x 8 MMSE with sigma^2 = 0.
   * - ``ul_planes_partial_group``
     - 64 x 6 (two padding layers), G = 4 over resource blocks 268 to 272.
   * - ``descriptors``
     - One descriptor per field check, a misaligned output address, 100 equal jobs in one slot at
       SLOT_LEN 2,000 (13 accepted, 87 refused) and one job in the next slot.

Testbench
---------

The top-level testbench runs ``sq_top`` in Verilator with assertions on and a random initial
state. It is SystemVerilog with plain classes, queues and tasks, and only the reference model and
a thin DPI layer are C. System memory is one sparse memory of 64-byte lines with a write count
per byte, shared by the three AXI memory models, the tests and the scoreboard. Tests, drivers and
scoreboard are class methods, because Verilator copies a module task into every caller.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Content
   * - ``sq_tb_top.sv``, ``sq_tb_if.sv``
     - Clock, reset, the block, memory models and monitors, and the APB, reset, interrupt and
       watchdog signals seen by the tests.
   * - ``sq_tb_pkg.sv``
     - Register map written from the interface chapter, sparse memory, job class (descriptor,
       layout, admission cost), error injection, write log, scoreboard, APB driver, cover groups
       and AXI memory model.
   * - ``sq_tb_env.sv`` with ``sq_tb_tests.svh``, ``sq_tb_corner.svh``, ``sq_tb_downlink.svh``,
       ``sq_tb_retry.svh``, ``sq_tb_review.svh``, ``sq_tb_cover.svh``
     - Register and ring tasks and the test sequences (uplink and errors, uplink corner cases,
       downlink, retry allowance, design-review cases, cover points).
   * - ``sq_tb_axi_mem.sv``
     - AXI memory model wrapper, one per manager, with its hold assertions.
   * - ``sq_tb_cost_mon.sv``, ``sq_tb_array_mon.sv``, ``sq_tb_reset_check.sv``
     - Monitors (below).
   * - ``sq_tb_props.sv``
     - The formal properties as concurrent assertions, bound into the units.
   * - ``sq_tb_watchdog.sv``, ``sq_tb_dpi.cpp``
     - Cycle watchdog, and the DPI layer of the model.

The APB driver changes its outputs on the falling edge, starts every access with a setup phase,
randomizes PPROT and the unused PWDATA, and requires ``o_pready`` in the second access cycle and
``o_pslverr`` low unless an error is expected. A reset followed by an access in the first cycle
after ``i_rst_n`` rises is one task.

AXI memory models
~~~~~~~~~~~~~~~~~

Each model drives registered ready, valid and payload and gives every transaction its own
latency. Read beats are returned one at a time from a random burst whose latency has expired, so
IDs interleave while bursts of one ID keep their order. Write data may come before its address.
The models reset with the block and drop everything outstanding.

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
     - 70 % of cycles
     - 15 % of cycles
     - always
   * - RVALID, BVALID offered
     - 70 % of cycles
     - 20 % of cycles
     - whenever a response is due

An error range makes a read burst that overlaps it return SLVERR or DECERR on every beat with no
data, and a write burst write nothing and get the error. The strobed bytes of a failed write still
count as written, so a failed record write is seen as issued. A model fails the test on:

* a burst longer than 16 beats or across 4 KB, an unaligned address, a size other than the bus
  width, a burst type other than INCR, AxCACHE other than 4'b0011 or AxPROT other than 3'b000;
* a request or write beat that changes or is withdrawn before it is accepted;
* WLAST on the wrong beat, or ``wvalid`` of a burst before its ``awvalid``;
* a reused outstanding ID or more than 32 reads or 16 writes outstanding on a sample manager, a
  descriptor ID other than 0, a descriptor read that is not one 2-beat burst at a 64-byte
  boundary, or a status write that is not one beat with one aligned 4-byte strobe;
* a valid or ready from the block while ``i_rst_n`` is low, after the first reset edge.

Scoreboard
~~~~~~~~~~

Before the ring head is written, the model runs every posted descriptor against an overlay of
memory. After the ring has drained the scoreboard checks that every byte the model wrote has the
model's final value, that every record and status byte was written exactly as often as the model
wrote it, that no other byte was written, and that LAST_STATUS, LAST_TAG and the interrupt status
agree. A mismatch is reported with its address, both values and the job, group, layer, element,
symbol and subcarrier it belongs to.

After an abort or a bus error the scoreboard checks the termination invariants instead: the
expected status code and group count, exactly one record write per group, records in group order
on manager 1, no DONE record after a BUS_ERROR or ABORTED one, a record only after the write
responses of its group's outputs, DONE records and their outputs equal to the model, a stub
record holding only index, status and tag, and no byte outside the model's footprint.

Monitors
~~~~~~~~

``sq_tb_cost_mon.sv`` charges every cycle in which the array issue slot is owned by a command to
the command's group. An uplink group may own at most its admitted cycles (interface chapter,
Admission) and a downlink group ``sq_model_dl_group_cost``. A precoding window that straddles two
groups counts for the first. Retry Gram passes, and the overrun of the pass after a retry up to
16 cycles, are charged to the job's allowance of ``min(RETRY_MAX, n)`` times the Gram term plus
16. The monitor fails when a group or the allowance is exceeded, when a job takes more retries
than RETRY_MAX allows, and when the bounds and the allowance do not add up to the cost of the
job queue, or its inversion cycles differ from the model's (``sq_model_group_inversion_cycles``
per group and a batch interval per allowed retry). It prints the longest read-out of a group of
each job beside the inversion cycles charged per group.

``sq_tb_array_mon.sv`` reads the array's command port and norm drain by hierarchical reference
and counts commands by kind and norm beats by group. The fold tests at D = 4 time their events
with it.

``sq_tb_reset_check.sv`` holds ``o_pready``, ``o_pslverr``, ``o_irq``, every address and write
``valid``, and ``bready`` and ``rready`` of all managers low in every cycle in which ``i_rst_n``
is low, including the first cycle of a reset.

The simulator is built with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, so every register starts random. Each test sets a cycle limit, and
the watchdog reports its expiry as a failure. An assertion stops the simulation and fails the
test.

Test plan
---------

All tests use fixed seeds. Inputs are drawn from the seed at run time, and addresses lie above
4 GB with random 64-byte offsets within a page, so that bursts cross pages. Uplink jobs are MMSE
unless stated otherwise. Every test runs with the scoreboard, the monitors and all assertions. The
last column names the design-review row (design review chapter) or the cover group that the test
serves.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - What it checks
     - Serves
   * - ``smoke``
     - N = 8, L = 2, two groups, G = 1, S = 1. JOB_CYCLES.
     - ``cg_job``
   * - ``regs``
     - ID in the first cycle after reset, every register and counter at reset (RETRY_MAX 511),
       unmapped addresses, field widths, byte strobes, abort while idle, a second reset with CTRL
       written in its first cycle.
     - R6, R8, A2
   * - ``ul_full``
     - 64 x 8, 273 blocks, G = 1, S = 12, latency only. JOB_CYCLES and the testbench count
       against 110,592 cycles.
     - reference job
   * - ``ul_full_backpressure``
     - The same job under the default backpressure. Cycles printed, not held to the target.
     - ``cg_bus``
   * - ``ul_antennas``, ``ul_layers``, ``ul_groups``, ``ul_symbols``
     - N = 8 to 64 in one batch, L = 1 to 8 at N = 16 (MMSE and ZF), G = 1, 2 and 4 with
       partial last groups and the top block, S = 1 to 14.
     - R3, ``cg_job``
   * - ``ul_ring``
     - Ten jobs through a ring of four entries, posted while it runs. RING_TAIL wrap.
     - ``cg_job``
   * - ``ul_random``
     - Twelve random jobs (every field, both noise zeros, strides with gaps) under random bus
       settings.
     - ``cg_job``, ``cg_bus``
   * - ``ul_zf``
     - ZF at 8 x 8, 16 x 4, 64 x 8 and 32 x 1.
     - ``cg_job``
   * - ``ul_zero_channel``
     - One all-zero group under MMSE and ZF.
     - R1, R5
   * - ``ul_singular``
     - Two identical user columns under ZF at two levels 30 dB apart. RETRIED or SINGULAR.
     - R1, S2
   * - ``desc_invalid``
     - One descriptor per field check, one failing three, negative zero noise, reserved bit 19.
       Cause bits, no other write, FAIL interrupt.
     - ``cg_outcome``
   * - ``admission``
     - Jobs one cycle over and exactly at 90 % of the slot, the same slot again, a new slot, an
       INVALID job. Decisions from the testbench's own cost formula, compared with the model's.
     - R9, S4
   * - ``admission_slot``
     - Two array-bound jobs at two thirds of the limit in one slot, a small job beside them, then
       inversion-bound jobs. The second job of each slot is REFUSED and the two sums stay apart.
     - S4
   * - ``ul_backpressure``
     - Three jobs under heavy backpressure.
     - ``cg_bus``
   * - ``reset_mid_job``
     - Reset after the fifth record with CTRL written in the first cycle out of reset, then a
       second reset with RING_BASE_LO written in its first cycle. Writes only inside the
       footprint, registers at reset, later jobs by scoreboard.
     - R8
   * - ``abort``
     - Abort once busy and after records 2, 11 and 22 of 24, abort while idle, then a job.
       Termination invariants, ABORTED, ENABLE cleared, RING_TAIL advanced, IDLE.
     - R6, ``cg_outcome``
   * - ``abort_prefetch``, ``disable_prefetch``
     - Job B read behind job A, then an abort (or ENABLE cleared) and B's entry rewritten as
       job C. C runs, nothing of B is written or kept in the slot sums.
     - S3
   * - ``err_sample_read``, ``err_sample_write``
     - SLVERR or DECERR on sample and channel reads, on output writes of groups 5 and 0, each
       followed by a clean job. BUS_ERROR, ERR_CODE, ERR_ADDR of the first error, ENABLE kept.
     - R6, ``cg_outcome``
   * - ``err_record_write``
     - DECERR on every record from group 3 on, SLVERR on every record. One record write per
       group, outputs by the model, channel 4.
     - R7
   * - ``err_desc_read``, ``err_status_write``
     - SLVERR on a descriptor read, DECERR on a status write. HALT interrupt, HALTED, RING_TAIL
       kept, the job runs after ENABLE is set again.
     - ``cg_outcome``
   * - ``case_*``
     - The committed case files in batches of up to 15 jobs, model status against the file.
     - R1, R3, R5
   * - ``ul_identical_zf``
     - ZF 32 x 4, identical columns in the middle of five groups. CNT_RETRY up by one, RETRIED on
       that group only, positive loading.
     - R5
   * - ``ul_layers_one``
     - L = 1 at N = 64, 8 and 32. Record SINR words of layers 1 to 15 zero.
     - ``cg_job``
   * - ``ul_square_8x8_zf``
     - Two 8 x 8 ZF jobs (Rayleigh at rms 2^-3, and G = 2).
     - R3
   * - ``ul_zero_group``
     - Group 3 all zero under MMSE and ZF. REF_FLOOR and SINGULAR (ZF), LAYER_FLOOR with every
       mask bit (MMSE), zero outputs, no retry, no other flag.
     - R1
   * - ``ul_weak_rayleigh``
     - Twelve Rayleigh groups 30 dB below nominal under MMSE and ZF. No flag, no retry.
     - R1
   * - ``ul_singular_batch``
     - ZF 16 x 8 over 24 groups, group 11 singular while later groups hold every matrix slot.
     - R4
   * - ``ul_phase_counters``
     - 64 x 8 over ten groups, no bus latency. CNT_GRAM, CNT_FILTER and CNT_DETECT together
       within the admitted cost.
     - R3, R11
   * - ``abort_retry``
     - ZF with identical columns from group 4 on, aborted when CNT_RETRY moves. RETRIED on every
       DONE group from group 4, because RETRY_MAX at reset grants every retry.
     - R6, A2
   * - ``err_record_unmapped``
     - 8 x 2 over 220 groups, DECERR on the record area from group 200. One record burst per
       group, ERR_ADDR at record 200.
     - R7
   * - ``sinr_rtl``
     - ``dv/scripts/sinr_rtl.py`` with 20 draws per level (Accuracy).
     - SINR target
   * - ``d4_ul_64x8`` (D = 4)
     - 64 x 8 over four groups, S = 2.
     - ``cg_job``
   * - ``d4_dl_64x16`` (D = 4)
     - DL 64 x 16 under ZF and RZF, G = 1, 2 and 4 with partial last groups, default
       backpressure.
     - A6
   * - ``d4_dl_shapes`` (D = 4)
     - Twelve short random DL jobs, N = 8 to 64, L up to min(N, 16), random bus settings.
     - ``cg_job``
   * - ``dl_smoke``
     - DL ZF 16 x 4, two groups, no bus latency. JOB_CYCLES.
     - ``cg_job``
   * - ``dl_zf``, ``dl_rzf``
     - DL at 8 x 5, 16 x 12, 32 x 16, 64 x 16, 64 x 9 and 32 x 3, G = 1, 2 and 4, S = 1 to 4,
       ZF, and RZF with regularizations 10^-3, 2^-24, 0.01 and 0.
     - R2, D1
   * - ``dl_random``
     - Twelve random DL jobs under random bus settings.
     - R2, ``cg_job``
   * - ``dl_layers_one``
     - DL with L = 1 at N = 64, 8 and 32. Column scales and shifts of layers 1 to 15 zero.
     - ``cg_job``
   * - ``dl_square_8x8_zf``
     - Two DL 8 x 8 ZF jobs.
     - ``cg_job``
   * - ``dl_zero_group``
     - Group 3 all zero under ZF and RZF.
     - R1, R5
   * - ``dl_identical_zf``
     - DL ZF 32 x 4 with identical columns in the middle group. CNT_RETRY up by one.
     - R5, D1
   * - ``ul_dl_switch``
     - UL 64 x 8, DL RZF 64 x 16 and UL ZF 16 x 4 in one batch, AWREADY and WREADY in 15 % of
       cycles, BVALID in 20 %.
     - ``cg_job``
   * - ``dl_abort``
     - DL RZF 16 x 8 over 24 groups, aborted once busy and after records 2, 11 and 22.
     - R6
   * - ``dl_err_read``
     - DL ZF 64 x 16, SLVERR on a symbol line of group 5. ERR_CODE channel 2.
     - ``cg_outcome``
   * - ``dl_budget``
     - DL ZF 64 x 16 over 273 blocks, G = 4, S = 12 and S = 11, latency only. Costs with a retry
       of 80 array and 1,200 inversion cycles per group (177,396 array cycles at S = 12, 164,340
       array and 165,600 inversion cycles at S = 11). S = 12 REFUSED, S = 11 DONE with JOB_CYCLES
       within SLOT_LEN.
     - D3, A2
   * - ``dl_reset_mid_job``
     - DL RZF 32 x 8 reset after the fifth record, DL ZF reset after the third, each with a
       register written in the first cycle out of reset.
     - R8
   * - ``ul_retry_allowance``, ``dl_retry_allowance``
     - RETRY_MAX 2, a ZF job with five failing groups and an all-zero group, then jobs with their
       own allowance. Retried and denied groups, loading 0 and zero outputs of denied groups.
     - A1
   * - ``retry_max_zero``
     - RETRY_MAX 0, RETRY_MAX written while a job runs, and a job REFUSED at RETRY_MAX 1 and
       accepted at 0.
     - A1, A4
   * - ``ul_mmse_retry``, ``dl_rzf_retry``
     - Identical columns and an all-zero group with sigma^2 = 0 or regularization 0.
     - ``cg_group``
   * - ``retry_singular``
     - RETRY_LOAD 0, identical columns in a UL and a DL ZF job. RETRIED and SINGULAR.
     - ``cg_group``
   * - ``ul_dl_shapes``
     - UL MMSE 64 x 2, UL ZF 64 x 3, DL RZF and ZF 32 x 7.
     - ``cg_job``
   * - ``dl_desc_invalid``
     - DL descriptors with L = 17, L = 9 at N = 8, MMSE, and L = 0 with mode 3.
     - ``cg_outcome``
   * - ``abort_last_record``
     - A job aborted in the first cycle in which all its records are in memory.
     - ``cg_outcome``
   * - ``err_chan_read_late``, ``err_record_last``
     - SLVERR on the channel block of the last group, DECERR on the last record.
     - ``cg_outcome``
   * - ``err_desc_prefetch``, ``err_status_write_invalid``, ``err_desc_discarded``
     - A failing prefetch behind a running job, a failing status write of an INVALID
       descriptor, and a failing descriptor read discarded by clearing ENABLE before its
       response.
     - ``cg_outcome``
   * - ``dl_coef_single_slot``
     - DL at L = 9 to 16, four single-symbol groups back to back, then under backpressure.
       Assertion ``coef_single_slot``.
     - D4
   * - ``dl_record_wait``
     - Single-symbol DL groups with BVALID in 1 % of cycles. Eight groups wait for their record
       at once.
     - D6
   * - ``dl_odd_first``
     - DL with L = 1 and 2 from odd first blocks, N = 8 to 64, S = 1 to 14.
     - D7
   * - ``dl_single_symbol``
     - DL with S = 1 at L = 16 and L = 4. Every job done within the watchdog.
     - D8
   * - ``dl_identical_power``
     - Identical columns in one group of three DL ZF jobs. ``c_j`` within 0.1 dB of double
       precision and column power within 0.2 dB of 1.
     - D1, D9
   * - ``dl_phase_counters``
     - Six DL jobs at RETRY_MAX 0, latency only. CNT_DL_GRAM, CNT_DL_FILTER and CNT_PRECODE
       within their Downlink cost terms plus the gate allowance of 20 cycles per group.
     - S6
   * - ``reset_first_cycle``
     - A DL job reset after its third record with a CTRL write driven into the reset, then two
       more resets with a register written in the first cycle after each. No valid, ready, PREADY
       or interrupt in any reset cycle, and no effect of the write during reset.
     - R8
   * - ``d4_dl_fold_abort``, ``d4_dl_fold_reset`` (D = 4)
     - An abort in every cycle, or a reset in every second cycle, from ``L + 16`` cycles before
       the first norm beat of group 1 to four cycles after it, at L = 3 and 9.
     - A7
   * - ``d4_dl_fold_retry`` (D = 4)
     - Retries that follow a norm pass, a write pass and a precoding command.
     - A7
   * - ``dl_fetch_n8_l4``, ``dl_fetch_n8_l8``
     - DL 8 x 4 RZF and 8 x 8 ZF, 273 blocks, G = 1, S = 14 (the largest S that admission
       accepts), latency up to 200. Admitted cost against the interface chapter, an 8 x 16
       descriptor refused INVALID, JOB_CYCLES within SLOT_LEN and no cycle in which the array
       waits for symbols. Prints the fetch-table hold and matrix-slot occupancy.
     - fetch at N = 8
   * - ``dl_n8_slot_shared``
     - Three 8 x 8 jobs of 273 blocks, S = 14, in one slot at RETRY_MAX = 0. Each status against
       the slot sums of the interface chapter and the model (the first job DONE and bit-exact,
       the other two REFUSED), and the slot's busy cycles within SLOT_LEN.
     - admission
   * - ``abort_record_read``
     - Aborts timed from 0 to 6 cycles after the start of a record's SINR read, in uplink and
       downlink jobs. At least one termination per direction lands in the read. ABORTED status
       and record for the group being read, DONE for the one before, a clean job after.
     - R6, ``cg_outcome``
   * - ``ul_heavy_rready``
     - 64 x 8 jobs with S = 14 under heavy backpressure until RREADY holds a sample read beat.
     - ``cg_bus`` (``cp_heavy_stalled``)
   * - ``ul_retry_negative_load``
     - UL ZF 8 x 2 with two parallel columns and RETRY_LOAD = -0.5. The loaded diagonal has a
       negative element, and the reference is picked by a binary32 compare. Bit-exact.
     - R1, R5
   * - ``d4_switch_fold_tail`` (D = 4)
     - Three uplink jobs of one 12-element group at L = 8, each followed by a downlink job, on a
       stall-free bus. The last pass has folds without elements, and no job starts while a
       command is in the sequencer.
     - ownership
   * - ``d4_fold_credit``, ``d4_fold_invalid`` (D = 4)
     - Ten 64 x 6 uplink jobs of one 12-element group, then jobs alternating with 8 x 2
       downlink jobs, and the same with INVALID descriptors between them. Every output credit
       comes back and every job completes.
     - R6
   * - ``d4_fold_shrink`` (D = 4)
     - A 64 x 2 job run alone twice and then after a 64 x 6 job. Its JOB_CYCLES after the
       larger job stay within half a detection fold of the job run alone.
     - ownership

The following case of the plan has no test.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Planned check
   * - Downlink ZF and RZF with layers of unequal channel energy at the top level
     - Bit-exact against the model and within tolerance of double precision, with one output
       scale.

Results
~~~~~~~

Every test of both lists passed at seed 1 in the clean-clone CI run (CI), and
``dl_n8_slot_shared`` passed at seed 1 in ``make test`` (suite tb). The reference jobs give:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Job
     - Target
     - Measured
     - Make target
   * - ``ul_full``, JOB_CYCLES at seed 1
     - 110,592
     - 101,397
     - ``make test`` (suite ``tb``)
   * - ``dl_budget``, JOB_CYCLES at seed 1
     - 184,320 (SLOT_LEN)
     - 165,121
     - ``make test`` (suite ``tb``)

``ul_full_backpressure`` prints its cycles and is not held to the target, because the default
backpressure limits each sample manager to 0.7 beats per cycle (scheduler chapter).

Cover points and coverage
-------------------------

The cover points of the plan are cover groups in ``sq_tb_pkg.sv``. Verilator keeps every bin of
a plain cross and ignores ``binsof``, so where a cross would hold a combination that cannot
occur, the group samples one coverpoint per value of the first item under ``iff`` with only the
bins that can occur. Every bin is therefore in the plan.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Group
     - Cover points and sampling
     - Crosses
   * - ``cg_job``
     - Direction, mode, N, L (1 to 8 each, above 8), G, partial last group and S (1, 2 to 6,
       7 to 11, 12, 13, 14) of every posted job that passes the field checks.
     - mode x N, mode x L, N x L, G x partial last group
   * - ``cg_group``
     - Mode and each record flag of every group of a DONE job.
     - mode x RETRIED, RETRIED x SINGULAR, mode x REF_FLOOR
   * - ``cg_outcome``
     - Status code of every job, termination cause (abort, the bus error channel, none) and its
       phase (before the first record, between records, after the last), taken from the records
       in memory when the abort was written or the error returned.
     - cause x phase
   * - ``cg_bus``
     - Port, channel, handshake state (transfer, valid held without ready) and bus setting in
       every cycle in which a valid is high.
     - port x channel x state, channel x state x setting

These combinations are left out of the plan. All but the last cannot occur.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Combination
     - Reason
   * - MMSE with L above 8, N = 8 with L above 8
     - The field checks refuse them.
   * - G = 1 with a partial last group
     - A group of one block is always whole.
   * - Channel read, sample read or sample write error after the last record
     - A record is issued only after its group's reads and output write responses.
   * - Record write error after the last record
     - The failed record is not in memory, so some record is always missing.
   * - Status write error between records
     - The status follows the last record of its job.
   * - Completed job before the first record or between records
     - A completed job has all its records.
   * - B held without BREADY, R held without RREADY on the descriptor manager
     - The block holds these ready whenever a response can be due.
   * - AW, W or AR held without ready under the latency-only and stall-free settings
     - These settings keep every ready high.
   * - R held without RREADY under heavy backpressure
     - RREADY falls only when the two-entry landing queue of ``sq_hbuf`` is full, which needs
       three beats in a row while the array reads the bank being landed. With RVALID in 20 % of
       cycles no test produced it. The stall is hit under the other settings.

``make coverage`` measures line and branch coverage and the cover bins over the lists ``tb``
(D = 16, with ``sinr_rtl``) and ``tb4`` (D = 4), built with ``--coverage-line --coverage-user``.
``scripts/coverage.sh`` merges the ``.cov`` files of the two log folders, writes
``build/coverage/summary.txt`` and annotated sources in ``build/coverage/annotated``, and fails
below 90 % lines or branches, on an unhit bin, on a build without a coverage file and on a summary
without a figure. Every file in the log folders counts, so a reused build folder should be
cleaned first. The unit benches are not counted, because Verilator keys a point by its hierarchy.
The script drops the parameter part of a page name, so a point counts as hit when either build
hits it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Exclusion (``dv/coverage/exclude.vlt``)
     - Reason
   * - ``dv/``, ``verilated_std.sv``
     - Only the RTL is measured.
   * - Macro selection functions of ``sq_ram_1r1w.sv`` and ``sq_ram_sp.sv``
     - Called only in the layout build (``SQ_ASAP7_MACROS``).
   * - Cost table functions of ``sq_jobq_cost.sv``
     - Evaluated at elaboration into localparams.
   * - Functions whose branches end in ``return`` (``sq_fpu.sv``, ``sq_post_factor.sv``,
       ``sq_post_scale.sv``, ``sq_cvt_load.sv``, ``sq_array_drain.sv``)
     - Verilator 5.052 does not count a point whose block leaves the function through a
       ``return``.
   * - ``default`` of the state machines in ``sq_jobq.sv`` (two), ``sq_cvt_load.sv`` and
       ``sq_post_record.sv``
     - Every state is listed and the state is reset.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Figure
     - Target
     - ``make coverage``, lists ``tb`` and ``tb4`` merged, seed 1
   * - Line points
     - 90 %
     - 1,199 of 1,212 (98.9 %)
   * - Branch points
     - 90 %
     - 1,679 of 1,718 (97.7 %)
   * - Cover bins
     - every bin
     - 246 of 246

The unhit points are infinities, NaNs and saturation in the conversions (Q1.15 inputs never
produce them), range checks whose failing arm neither size takes, events inside windows of a few
cycles in ``sq_post_record``, ``sq_jobq`` and ``sq_post_pack``, a read from the landing queue of
``sq_hbuf``, a retry header waiting for the operator in ``sq_cvt_load``, and stall arms of the
scheduler and the Gauss-Jordan engine.

Accuracy
--------

Gauss-Jordan inversion
~~~~~~~~~~~~~~~~~~~~~~

The Gauss-Jordan suite of ``make -C dv/model test`` (seed 7, 200 matrices per size) inverts
Hermitian positive-definite matrices built through the SVD, with singular values spread
log-uniformly up to a condition number drawn from 1 to 100 and a scale from 2^-12 to 2^6, rounded
to binary32, at PIVOT_THRESH of reset. Errors are taken against the double-precision inverse of
the rounded matrix, and the mean errors are normalized to its RMS value. No pivot failed.

=====  ==========================  ==========  =================
n      Worst ||XG - I||_F/sqrt(n)  Mean error  Mean square error
=====  ==========================  ==========  =================
1      1.4e-7                      4.9e-8      3.6e-15
2      4.7e-6                      5.1e-7      6.8e-13
4      5.5e-6                      4.4e-7      4.3e-13
8      3.9e-6                      3.4e-7      2.7e-13
12     4.4e-6                      3.5e-7      2.4e-13
16     3.6e-6                      3.5e-7      2.5e-13
=====  ==========================  ==========  =================

The target is 2^-12. The engine's own figures are in the Gauss-Jordan chapter.

Post-detection SINR
~~~~~~~~~~~~~~~~~~~

``dv/scripts/sinr_accuracy.py`` draws i.i.d. CN(0, 1) channels of 64 antennas and 8 layers at a
given RMS level, rounds them to Q1.15 and sets sigma^2 for 30 dB SNR per layer and antenna. The
SINR of layer ``k`` is computed from the 16-bit filter ``W`` (scaled back by ``2^-(15 + g_k)``)
on the unrounded channel, ``|w_k h_k|^2 / (sum over j != k of |w_k h_j|^2 + sigma^2
||w_k||^2)``, against the double-precision MMSE SINR ``1 / (sigma^2 [(H^H H + sigma^2 I)^-1]_kk)
- 1``. Options are ``--draws`` (1,000), ``--seed`` (2024) and ``--levels`` (log2 of the RMS).

``dv/scripts/sinr_rtl.py`` runs the same draws through the RTL, one draw per group of an uplink
MMSE job (G = 1, S = 6) with the scoreboard on, and reads the filter back from the outputs.
Element ``e`` of a group holds row ``e`` of a 64 x 64 Hadamard matrix times the largest amplitude
``A`` that keeps every output of the double-precision filter below 7, and ``W = X Had 2^15 / (64
A)``. A saturated output, a failed simulation or a missing output word fails the check.

===========  ================  ====================  ====================
Channel RMS  Worst, make sinr  Worst, make sinr-rtl  Layers beyond 0.1 dB
===========  ================  ====================  ====================
2^-6         -0.064 dB         -0.060 dB             0 of 8,000
2^-2         -0.009 dB         -0.011 dB             0 of 8,000
===========  ================  ====================  ====================

Both targets run 1,000 draws per level at seed 2024, and every RTL group is bit-exact against the
model. Below about 2^-6.5 the target is missed, and a double-precision MMSE filter built from the
same rounded channel loses as much (``sinr_accuracy.py --levels=-7,-8,-9``):

===========  ===============  ==================================  ====================
Channel RMS  Worst deviation  Worst loss, rounded-channel filter  Layers beyond 0.1 dB
===========  ===============  ==================================  ====================
2^-7         -0.24 dB         -0.24 dB                            1,657 of 8,000
2^-8         -0.76 dB         -0.76 dB                            7,929 of 8,000
2^-9         -3.08 dB         -3.05 dB                            8,000 of 8,000
===========  ===============  ==================================  ====================

Downlink precoder
~~~~~~~~~~~~~~~~~

``dv/model/test/test_dl.py`` (seed 11, 200 draws per row, part of ``make -C dv/model test``)
builds channels of 16 to 64 antennas and 2 to 16 layers at a given Gram condition number and an
RMS level from 2^-11 to 2^-1.5. ZF leakage is the power of the off-diagonal elements of a row of
``H^H W`` relative to its diagonal element (``W = Wq / 2^15``). The RZF column error is ``||w_j -
w_ref_j||^2`` against the unit-norm column ``j`` of ``H (H^H H + rho I)^-1``. The worst draw up to
condition number 100 must stay below -40 dB. Condition number 1,000 is not checked.

================  =================  ==========================  ==========================
Measure           Condition number   Median (dB)                 Worst (dB)
================  =================  ==========================  ==========================
ZF leakage        1, 10, 100, 1,000  -83.5, -78.5, -65.8, -50.1  -78.1, -72.8, -57.4, -38.1
RZF column error  1, 10, 100         -80.7, -79.6, -77.1         -76.5, -74.5, -69.3
================  =================  ==========================  ==========================

For two identical user columns under ZF every group is retried and none is floored, the column
power of ``Wq`` stays within 0.072 dB of 1 (limit 0.1 dB), and ``c_j`` within 0.043 dB of the
double-precision inverse column norm with the loading of the record.

Formal proofs
-------------

``make formal`` runs each proof with SymbiYosys (``dv/formal/run.sh``) in ``mode prove`` with
the ``smtbmc`` engine and Bitwuzla, so the base case and the induction step must both pass. The
design is read with ``read_slang`` and ``SYNTHESIS`` and ``FORMAL`` defined, which compiles the
``FORMAL`` blocks at the end of the modules. Every property is an immediate or one-expression
clocked assertion over helper registers. A missing tool, a failed, undecided or unrun proof and a
time-out after 900 seconds fail the target.

.. list-table::
   :header-rows: 1
   :widths: 12 26 14 8 40

   * - Proof
     - Design
     - Sizes
     - Depth
     - Assumptions
   * - ownership
     - ``sq_sched`` with ``sq_array_seq`` and the operand line of ``sq_array``
       (``dv/array/sq_sched.sby``)
     - D = 4
     - 4
     - Reset at start. Fetch, retry, matrix-free, coefficient and output-credit inputs and the
       idle flags of other units free. A job starts only while ``o_idle`` is high, and the job
       register changes only then. The array counts as idle when the sequencer is not busy, the
       operand line is empty and a free drain input is high.
   * - admission
     - ``sq_jobq_cost`` (``dv/jobq/sq_jobq_cost.sby``)
     - D = 16
     - 3
     - Reset at start, every input free.
   * - tag order
     - ``sq_gj`` with abstract slots and datapath (``dv/formal/sq_gj.sby``)
     - 8 slots, 2 lanes
     - 4
     - Reset at start. First headers in tag order from any tag on an empty engine, a first
       header only to a free slot and a retry header only to the slot that waits for it. Jobs
       start on an empty engine, and ``retry_max`` holds while it is not empty.
   * - records
     - ``sq_post_record`` (``dv/formal/sq_post_record.sby``)
     - 16 entries, 16 layers
     - 4
     - Reset at start. Jobs start after the previous one ends, the job register holds during a
       job, a response answers a record that was sent and not yet answered.
   * - termination
     - ``sq_post_record`` with a bounded write channel (``dv/formal/sq_post_record_term.sby``)
     - 16 entries, 16 layers
     - 3
     - As for records. A request or beat waits at most 2 cycles for its ready, and a record is
       answered at most 4 cycles after its request is accepted. ``i_term`` holds from the
       termination to the job end, and ``i_flush_done`` comes at least one cycle after it, while
       the unit is idle and every record sent has been answered. A job has at least one group.
   * - status
     - ``sq_jobq`` and ``sq_jobq_axi``, the field check and the cost as stubs with free outputs
       (``dv/formal/sq_jobq_status.sby``)
     - D = 4
     - 4
     - Reset at start. The status write waits at most 2 cycles for AWREADY and for WREADY and at
       most 3 cycles in a row with BREADY high and no response, and a response comes only for
       the outstanding write. Every other input is free.

The depth is the induction window, and an inductive proof covers every reachable state, so no
bound on job length or group count applies. D changes only the folds and slots of a command, and
the lane count only the spread over banks, so the smallest built sizes are used. The slot count
and the 8-bit tags are the product's. In the tag-order proof ``sq_gj_slot_abs.sv`` replaces the
slot by a module with the same ports whose states move as in the real slot, with the arithmetic
as one working state that may end in any cycle, and ``sq_gj_stubs.sv`` gives the storage, lanes
and pivot unit free outputs.

Every proved property is also a concurrent assertion in ``dv/tb/sq_tb_props.sv`` with its own
helper registers, bound into the unit, so every top-level test at both sizes checks it.

.. list-table::
   :header-rows: 1
   :widths: 12 30 32 26

   * - Proof
     - Property
     - Meaning
     - Concurrent assertion (bound module)
   * - ownership
     - ``formal_one_owner``
     - At most one phase loads the command register, the held command belongs to the running
       job's direction, and an open window holds a downlink precoding command.
     - ``owner_one_command``, ``owner_command_in_direction``, ``owner_window_precode``
       (``sq_tb_owner_props``)
   * - ownership
     - ``formal_owner_in_direction``
     - The owner the array reports is idle or a phase of the running job's direction.
     - ``owner_phase_in_direction`` (``sq_tb_owner_props``), and ``owner_in_direction`` in
       ``sq_sched``
   * - ownership
     - ``owner_is_issuing_phase``
     - The owner the array reports is the phase of the operation it issues.
     - same name (``sq_tb_seq_props``)
   * - ownership
     - ``one_command_until_its_end``
     - Every operation up to the last one of a command belongs to that command.
     - same name (``sq_tb_seq_props``)
   * - admission
     - ``formal_decision_consistent``
     - A held decision that is not a refusal has both ``10 * sum`` within ``9 * SLOT_LEN``.
     - ``admission_decision_fits`` (``sq_tb_admission_props``)
   * - admission
     - ``formal_sums_never_over_budget``
     - The same of the committed slot sums, retry term included.
     - ``admission_slot_fits``
   * - tag order
     - ``formal_retire_in_tag_order``
     - A retirement after the first carries the tag after the last retired tag.
     - ``gj_retire_in_tag_order`` (``sq_tb_gj_props``)
   * - tag order
     - ``formal_retire_none_skipped``
     - Every slot that holds a group lies within eight tags of the retirement pointer.
     - ``gj_retire_none_skipped``
   * - tag order
     - ``formal_outcome_in_tag_order``, ``formal_outcome_none_skipped``
     - First outcomes are taken in tag order, and the pointer never passes an undecided first
       attempt.
     - ``gj_outcome_in_tag_order``, ``gj_outcome_none_skipped``
   * - tag order
     - ``formal_retire_after_outcome``
     - A group retires only after its first outcome was taken.
     - ``gj_retire_after_outcome``
   * - tag order
     - ``formal_grants_within_allowance``, ``formal_grants_within_job``,
       ``formal_retries_within_grants``
     - Retries granted in a job never exceed its ``retry_max``, and requests never exceed
       grants.
     - ``gj_retries_within_allowance``
   * - records
     - ``formal_records_in_order``
     - Every record request taken is for the group equal to the records sent, below the group
       count.
     - ``record_for_next_group`` (``sq_tb_record_props``)
   * - records
     - ``formal_records_complete``
     - When the job ends, exactly one record has been sent per group.
     - ``record_every_group``
   * - termination
     - ``formal_term_to_job_end``
     - ``o_job_end`` comes at most 11 R - 1 cycles after ``i_flush_done``, with R the records
       left at the end of the flush.
     - ``term_within_bound`` while the write channel stays within the proof's bounds
       (``sq_tb_term_props``)
   * - termination
     - ``formal_term_steps_or_waits``
     - The cycles since the end of the flush are at most five per record issued, plus the cycles
       spent waiting for the write channel, plus two. This form holds without the channel
       bounds.
     - ``term_steps_or_waits``
   * - status
     - ``formal_end_to_status``
     - The report (RING_TAIL advanced, ``o_report`` valid) comes at most 9 cycles after the
       cycle that follows ``i_job_end``, that is within 10 cycles of the job end.
     - ``status_within_bound`` while the channel stays within the proof's bounds
       (``sq_tb_status_props``)
   * - status
     - ``formal_end_steps_or_waits``
     - The report comes at most 4 cycles after the cycle that follows ``i_job_end`` plus the
       cycles that wait for the descriptor write channel.
     - ``status_steps_or_waits``

The induction steps pass at these depths with strengthening assertions that are proved with the
properties: ``open_is_active`` and ``sequencer_in_direction`` (ownership), ``formal_grants_counted``,
``formal_retry_slot_waits``, ``formal_live_window``, ``formal_one_read``,
``formal_outcome_pointer`` and in ``sq_gj_rdout`` ``formal_idle_empty``, ``formal_one_final``
and ``formal_queue_count`` (tag order), ``formal_records_counted`` (records),
``formal_record_unit_consistent``, ``formal_term_clock``, ``formal_term_work``,
``formal_term_request``, ``formal_term_beats``, ``formal_term_steps`` and
``formal_term_answers`` (termination), and ``formal_status_write_idle``,
``formal_status_write_steps`` and ``formal_end_clock`` (status). The record properties hold for
any sequence of ``i_term`` and ``i_flush_done``, so they cover the termination records after an
abort. The assumptions of the ownership proof are checked in every top-level test by
``job_start_on_idle`` and ``job_held_while_busy``, and those of the termination proof by
``term_job_has_groups``, ``term_held_to_end`` and ``term_flush_end_idle``.

Each proof and each bound assertion has been run on a copy of the tree with a planted fault
per property (for example the refusal comparing ``9 * sum``, or the retirement pointer stepping by
two). No faulty copy was proved, and every fault failed a top-level test on its assertion.

A job ends on its last record response, which can come while a command of the job is still in
the sequencer (before the fix of design review row V3, a detection pass at D = 4 ran its folds
without elements after its records were written). The job queue therefore takes the next
descriptor only while ``sq_sched`` reports idle, which includes an idle array, so no command of
one job runs under the next. ``d4_switch_fold_tail`` checks this at the uplink-to-downlink switch
behind a pass whose last folds hold no elements.

Together the termination and status proofs bound a terminated job from the end of its flush to
its status report at 11 R + 9 cycles under the channel bounds above, because ``sq_post`` passes
``o_job_end`` to ``sq_jobq`` in the same cycle. The flush itself, from the abort or bus error to
``i_flush_done``, waits for every unit and every outstanding AXI transaction and is bounded only
by the testbench watchdog. The retry bound ``retry_served_in_bound`` of ``sq_sched`` is a
simulation assertion only. The channel bounds of the two progress proofs are much tighter than
the 200-cycle latency of the testbench, so the forms that add the channel waits are the ones
checked in every test.

Planted faults in copies of the tree show that the new proofs fail: ``o_idle`` of ``sq_sched``
without the array idle (the ownership induction fails on ``formal_owner_in_direction``), a
termination record that also waits for its table entry (``formal_term_to_job_end`` fails from
reset at step 15). With the status bound lowered by one cycle the status proof fails its
induction on ``formal_end_clock`` and ``formal_end_to_status``, and no fault of the status path
itself was planted.

Mutants
-------

``dv/mutants/table.tsv`` holds 31 one-line RTL faults of the 32 drawn. They are deliberate test
bugs, applied only to copies of the tree, never to the product. ``scripts/mutants.py draw`` picked
their lines once with ``shuf`` from a fixed random source, 16 in control logic and 16 in datapath
logic across the units (30 in the first draw and two in a later one), and took each fault from a
fixed list of operators. M06, which left the table, was a control row, so the table holds 15
control and 16 datapath rows. Every draw was committed before any run of its rows. A later draw
only adds rows, numbered on from the highest id, and a row leaves the table only if its mutant
does not build or its line is gone.

``make mutants`` applies each row to a copy, checks that it builds, and runs the row's test or,
where the ``proof`` column names a module, proves the copy equivalent. A mutant is killed only when
a simulation ran and a check, an assertion or the watchdog failed. A build failure or a time-out
is no kill. A moved line is found by its old text (``scripts/mutants.py check``, ``--fix``). A
top-level row first runs the two tests of its ``focus`` column, and any outcome other than a kill
runs the whole suite, so the focus never changes a verdict.

An equivalence proof reads the tree (gold) and the copy (gate) with ``read_slang`` and
``SYNTHESIS``, keeps arrays as flops and every module below the named one as a black box, and
proves every eqy partition by SMT k-induction with Yices at depth 5, 300 seconds per partition.
An unproved partition or a missing ``eqy`` fails the target. The copy is read with slang's
``index-oob`` error demoted to a warning, because a constant index past the end of an array is
legal (a read returns X, a write is dropped) but slang rejects it.

.. list-table:: ``make mutants``
   :header-rows: 1
   :widths: 24 22 54

   * - Mutants
     - Outcome
     - Test or reason
   * - M01, M03, M04, M08, M11, M26, M27, M30
     - killed
     - ``jobq``
   * - M02, M15, M29
     - killed
     - ``gj``
   * - M05, M12, M14, M31
     - killed
     - ``post``
   * - M13, M17, M28
     - killed
     - ``cvt``
   * - M06
     - left the table, line gone
     - The statement became a binary32 compare of the reference.
   * - M16, M32
     - killed
     - ``fpu``
   * - M07
     - killed
     - ``sched_rate``
   * - M10, M18, M20, M21, M22
     - killed
     - ``tb``
   * - M19
     - proved equivalent
     - ``sq_array_seq`` at D = 16. The wider cast of ``rel >> 1`` is added into ``addr`` of
       ``SMP_ADDR_W + 1`` bits, and an addition never carries into lower bits.
   * - M23
     - proved equivalent
     - ``sq_fp_rsqrt``. The extra loop step writes one past the end of ``half_hold_r``, which
       is dropped.
   * - M24
     - proved equivalent
     - ``sq_gj`` with four lanes. The fifth lane reads past the operand arrays and drives
       outputs that do not exist, so it has no load.
   * - M25
     - proved equivalent
     - ``sq_gj_store`` with four lanes. A ninth slot's outputs would go to ``rdata[GJ_SLOTS]``,
       which does not exist.
   * - M09
     - survives, waived
     - ``post``. The extra loop step writes one past the end of ``mag2_meta_r``, but the eqy
       proof of ``sq_post_factor`` stays undecided on partition ``ctx_reg_r`` after 300 s.
       Listed in ``dv/tests/known_issues.txt``.

26 mutants are killed, 4 proved equivalent and 1 waived. M07 halves the command rate into a
ready array. ``tb_sched_rate`` (array suites) catches it by requiring four Gram passes in the
first four ready cycles. The top-level suite does not, because the array takes a command at most
every second cycle and the lost cycle hides behind the running pass.

Running
-------

.. code-block:: sh

   make -j 4 --output-sync=target lint test elab coverage formal mutants   # CI
   make -C dv/model test           # model self-checks
   make -C dv/tb ci                # build into build/tb, run the ci list
   make -C dv/tb long              # ul_full and ul_full_backpressure
   bash dv/tb/run.sh smoke abort   # named tests
   SEEDS="1 2 3" bash dv/tb/run.sh all
   bash dv/tb/run.sh d4            # build at D = 4 into build/tb4, run its list
   python3 scripts/mutants.py run --tests tb fpu gj --ids M07 M19 --parallel 2

Each test is one simulator run with ``+test=NAME`` and ``+seed=N`` (1 unless ``SEED`` or
``SEEDS`` is set), logged in ``build/tb/logs``, and prints ``PASS`` or ``FAIL``. The run ends
with ``N passed, N failed`` and fails when a test fails or prints no verdict. Every case file in
``dv/tests/cases/top`` runs as ``case_<file name>``. The ``ci`` list leaves out the tests of the
known-issues list, because the mutant runs use it, and ``make test`` runs ``all``. To reproduce
one uplink job, the test ``job`` runs ``SQ_JOB=mode,N,L,first,last,G,S``, and ``abort_one``
aborts the job of ``abort`` once record ``r`` is in memory and ``d`` more cycles have passed
(``SQ_ABORT=r,d``).

The ``d4`` list holds the tests whose jobs finish within seconds at D = 4 and the D = 4 tests of
the plan. Its expected costs come from the model at D = 4. Tests that use N = 16 and L = 4 use
N = 8 and L = 2 there, ``admission_slot`` leaves out its inversion-bound jobs, ``dl_err_read``
sets SLOT_LEN to 2^20, and ``dl_budget`` is left out.

The generated C++ is compiled with ``-O1`` and its setup code with ``-O0``, and
``--output-groups`` is fixed, so the generated code does not depend on ``JOBS``. With ccache
installed every compile runs through it (cache in ``build/ccache``) and sources are named
relative to the tree, so a mutant copy recompiles only what its line changes. ``--x-assign
fast`` is not used, because it would change the draws of every run.

CI
~~

``.ci/run`` installs ``make``, ``g++`` and ``ccache`` with apt and ``numpy`` and ``softfloatpy``
with pip, fails if a tool of the image is missing, and runs the CI command above. ``lint``,
``test``, ``elab-d4`` and ``formal`` start together. ``elab-d16`` waits for ``test`` and
``elab-d4`` because of their peak memory, and ``coverage`` and ``mutants`` wait for it because they read its files and
compiler cache. ``TEST_PARALLEL`` (4) and ``MUTANT_PARALLEL`` (4) set the suites and rows run at
once, and ``JOBS`` (3) the compile jobs per build and simulations per top-level run.

A run of ``.ci/run`` on a clean clone of this tree, with an empty HOME and no standard input,
passed in 1,548 seconds on 8 cores, within the half-hour aim: lint, 153 test verdicts (one known
failure), coverage, six proofs, both elaborations and 31 mutant rows (30 killed or proved, M09
waived). The D = 16 elaboration, which starts after ``test`` and ``elab-d4``, ends the run.

Elaboration check
~~~~~~~~~~~~~~~~~

``scripts/elab.sh`` runs Yosys with ``read_slang`` on ``rtl/sq_top.f`` (``elab-d16``) or
``rtl/sq_top_d4.f`` (``elab-d4``) and flattens the design, so the loop search crosses module
boundaries. After ``hierarchy -check``, ``proc`` and ``opt_clean`` it fails on any latch cell
and writes the statistics. It then runs ``check -assert``, which fails on a combinational loop,
a multiply driven net and a used net without a driver. A variable that is never assigned reads as
X in ``read_slang`` and is reported by Verilator's UNDRIVEN warning in ``make lint`` instead.

The ``check`` pass copies a cell's whole port for every bit edge it records, so its time grows
with the square of a cell's width. The design is therefore read with ``--no-implicit-memories``,
as in the flow, and three steps that keep the driver, the users and the combinational paths of
every bit run before ``check``:

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Step
     - Yosys commands
     - Result
   * - Wide arrays
     - ``memory_collect``, ``memory_map`` of memories of 1,024 bits or more per word,
       ``memory_unpack``
     - A register per word and a multiplexer tree per read port. No memory of the present RTL
       reaches this step.
   * - Bitwise selects
     - ``bwmuxmap``, ``demuxmap``
     - AND, OR, NOT and comparison cells.
   * - Cuts
     - ``techmap`` with ``scripts/elab_cuts.v``
     - ``$mux``, ``$and``, ``$or``, ``$xor``, ``$xnor`` and ``$not`` cells wider than 64 bits cut
       into 64-bit slices, the last one narrower, in one ``techmap`` iteration (``-max_iter 1``).

``make elab-faults`` (not part of CI) runs the script on the rows of
``dv/tests/cases/elab/faults.tsv``. A product row edits one line of a copy of ``rtl/`` and runs
at both sizes, and a case row elaborates a small design of that folder wide enough for the steps
above. A row passes only when the script fails with the expected message, or passes where the row
expects a clean design.

.. list-table:: ``make elab-faults``
   :header-rows: 1
   :widths: 8 62 30

   * - Row
     - Fault
     - Result
   * - E01
     - Latch: ``o_irq`` of ``sq_csr`` assigned in an ``always_latch`` block.
     - caught at D = 4; at D = 16 with the former cut only
   * - E02
     - Loop: the reset input of ``u_csr`` ANDed with ``o_pready``.
     - caught at D = 4; at D = 16 with the former cut only
   * - E03
     - Undriven: ``i_read_starved`` of ``u_csr`` left open.
     - caught at D = 4; at D = 16 with the former cut only
   * - E04
     - Multiply driven: ``o_idle`` of ``u_post`` connected to ``dma_idle``.
     - caught at D = 4; at D = 16 with the former cut only
   * - E05 to E08
     - Loop through a 2,048-bit register array read at an index from its own word, loop through a
       2,048-bit multiplexer, undriven input bit and second driver on an output bit of one.
     - caught
   * - E09
     - None (wide arrays at fixed and registered indices, wide multiplexers).
     - passes

Timed alone with ``/usr/bin/time`` on the shared 8-core machine, ``elab-d4`` took 887 seconds
(881 CPU seconds) and peaked at 10.9 GB, and ``elab-d16`` took 841 seconds (888 CPU seconds) and
peaked at 12.2 GB in its ``check`` pass. The cuts take about 100 seconds at D = 16, and
``opt_clean`` and ``check`` (about 250 and 230 CPU seconds) are the largest steps. The product
rows E01 to E04 at D = 16 were last run with a former cut that halved each wide cell once per
``techmap`` iteration, and have not been run with the present script
(``python3 scripts/elab_faults.py --sizes 16 E01 E02 E03 E04``).

Gate level
----------

``make gate`` and ``make gate-x`` simulate the synthesized netlists of the D = 4 build and are not
part of CI. Both first run ``make gate-netlists``, which takes every netlist from the synthesis
step of the flow with the configuration and SDC of ``make synth``. The units without a size
parameter are the runs of ``make synth``. ``sq_jobq``, ``sq_sched`` and ``sq_array`` are run at
D = 4, the array as one run that keeps its sub-units and reads the netlist of the
multiply-accumulate cell. The logic of ``sq_top`` is synthesized at D = 4 with every unit as a
black box. Its netlist instantiates each black box with the parameters of the RTL, which the unit
netlists no longer have, so they are removed from the copy that the simulations read.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Simulator
     - Standard cells
     - Macros
   * - Verilator
     - slow-corner Liberty views of the flow, read by Yosys (``read_liberty -ignore_miss_func``)
     - ``dv/gate/macros``
   * - Icarus
     - the platform's RVT Verilog models and ``empty.v``
     - ``dv/gate/macros``

The macro models have one module per macro, with the ports of the platform's LEF and Liberty
views, because the platform's own Verilog models do not match those views. Read data appears one
cycle after a read. The one-port output is unknown after a write or an idle cycle, and the
register-file output after a cycle without a read, so a wrapper that relied on a held output
would fail. A read of the word being written returns the old word, the write mask applies per
bit, and an unknown enable or address makes the whole array unknown. The ``ram`` suite of
``make test`` (``dv/gate/ram_check.sh``) builds ``sq_ram_sp`` and ``sq_ram_1r1w`` once with their
flop branch and once with ``SQ_ASAP7_MACROS`` and the models, drives 17 shapes with the same
traffic and compares every read. The shapes cover every macro, the tilings of the design and
partial rows and columns, and the suite fails if a shape does not map to macros.

``make gate`` builds the top-level testbench at D = 4 with ``SQ_TB_NETLIST``, which takes the glue
and every unit as netlists. The cost and array monitors and the bound properties tap nets inside
the units and are left out. It runs ``gate_smoke``, one MMSE uplink job and one ZF downlink job
of 8 antennas and 2 layers over two resource blocks (G = 1, S = 1), checked by the scoreboard
against the model. ``GATE_UNITS`` names units to take as netlists inside the RTL of the rest
instead.

``make gate-x`` runs ``dv/gate/sq_gate_x_tb.sv`` in Icarus, where every net and register starts
at X. ``i_rst_n`` is low from time 0 for one clock edge, the reset length of the interface
chapter, and the inputs are idle with every AXI ready high. On every falling edge the 18 control
outputs (``o_pready``, ``o_pslverr``, ``o_irq``, and the three valids and two readies of each
manager) must be known, and those gated with ``i_rst_n`` must be low while it is low. An ID read
in the first cycle after reset must return the ID with ``o_pslverr`` low, and the check then runs
for 200 more cycles. ``GATE_X_STUBS`` leaves units out as empty modules, whose outputs float, so
a pass with units left out also holds for their netlists, whereas a failure decides nothing.

.. list-table:: Gate-level results
   :header-rows: 1
   :widths: 38 36 26

   * - Check
     - Result
     - Measured with
   * - Macro models against the flop branch of both wrappers
     - 17 shapes on macros, 64,006 reads equal
     - ``make test`` (suite ``ram``)
   * - ``sq_csr`` and ``sq_dma`` as netlists in the RTL
     - ``gate_smoke``, ``smoke`` and ``dl_smoke`` pass
     - ``GATE_UNITS="sq_csr sq_dma" make gate``
   * - ``sq_jobq`` and ``sq_sched`` at D = 4 and ``sq_hbuf`` (72 macros) as netlists in the RTL
     - ``gate_smoke``, ``smoke`` and ``dl_smoke`` pass
     - ``GATE_UNITS="sq_jobq sq_sched sq_hbuf" make gate``
   * - Whole netlist in Verilator
     - not run
     - ``make gate``
   * - Whole netlist from X in Icarus
     - not run
     - ``make gate-x``
   * - From X with ``sq_hbuf``, ``sq_cvt``, ``sq_fpu``, ``sq_gj`` and ``sq_array`` left out
     - undecided: the AW and W valids of both sample managers are X from cycle 10, because
       inputs of ``sq_post`` from the units left out float
     - ``GATE_X_STUBS="sq_hbuf sq_cvt sq_fpu sq_gj sq_array" make gate-x``

The mixed runs were made on the RTL before the release-review fixes of the job queue, the
scheduler, the array sequencer and ``sq_post``. Neither simulation has been run on the whole
netlist of the D = 4 build (1,415,670 cells, of which the array takes 616,789). The netlists of
``sq_post`` and ``sq_gj`` took 1.80 GB and 2.64 GB to compile in Icarus, about 10 KB per cell, so
the whole netlist needs about 14 GB to compile, and Verilator had not finished reading the
``sq_post`` netlist alone after 31 minutes at 3.4 GB. The mixed runs built in 15 minutes at
1.35 GB (``sq_csr`` and ``sq_dma``, 66,828 cells) and 31 minutes at 3.30 GB (177,528 cells and
72 macros).

Not checked
-----------

* ``owner_in_direction`` is not proved, and no proof covers progress. The retry bound
  (``retry_served_in_bound``) is a simulation assertion only, and the time from an abort to the
  status write has no bound assertion. A hang there fails a test through the watchdog.
* No test reaches an error response after a job has ended in ``sq_jobq``, a termination while a
  record is read in ``sq_post_record``, a read from the landing queue of ``sq_hbuf``, or an R
  stall under heavy backpressure (left out of the plan above).
* Downlink layers of unequal channel energy have no top-level test (planned test above).
* The SINR target is missed below a channel rms of about 2^-6.5 (Accuracy).
* The DMA testbench reaches 1.53 to 1.70 read beats per cycle against the 1.73 of the budget, and
  the downlink symbol fetch at N = 8 is computed, not measured (DMA chapter).
* M09 is waived as a survivor.
* Coverage exclusions are given by line and must be checked by hand when a listed file changes.
* The whole CI run is above the half-hour aim.
