Scheduler
=========

``sq_sched`` runs the per-group pipeline of uplink and downlink jobs. It requests channel blocks
and samples from ``sq_dma``, issues Gram, filter and detection or precoding commands to
``sq_array``, and passes credits between the stages. Groups enter and leave every stage in group
order, so each stage is a single group pointer, and a resource held by a group is returned in the
same order. The one exception is
a retry, which re-runs the Gram of a group that ``sq_gj`` could not invert.

The lookahead is what keeps the inversion latency off the array: the Gram of a group runs as soon
as its channel has landed and a matrix slot is free, and its filter as soon as its coefficients
are in the array and a filter slot is free. Detection passes fill the array in between.

The parameter ``D`` must equal the array dimension, because the scheduler shapes detection passes
of 2D elements.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 14 46

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_job``, ``i_job_start``
     - in
     - ``job_t``, 1
     - Job fields, held for the whole job, and the start pulse that resets the per-job state.
   * - ``i_job_active``
     - in
     - 1
     - Issue is allowed only while it is high.
   * - ``i_term``, ``o_flush_done``
     - in, out
     - 1
     - Termination and the end of its flush (below).
   * - ``o_fetch_valid``, ``o_fetch``, ``i_fetch_ready``
     - out, out, in
     - ``fetch_req_t``
     - Fetch requests. A request is held until accepted, also while ``i_term`` is high.
   * - ``i_fetch_done_valid``, ``i_fetch_done_kind``
     - in
     - 1, ``fetch_kind_e``
     - Fetch completion, in request order per kind.
   * - ``o_cmd_valid``, ``o_cmd``, ``i_cmd_ready``
     - out, out, in
     - ``array_cmd_t``
     - Array commands, held until accepted.
   * - ``o_cmd_dl``
     - out
     - ``array_dl_cmd_t``
     - Filter pass kind and plane of a downlink command, held with ``o_cmd``. Zero in the
       uplink.
   * - ``i_pass_done``
     - in
     - ``pass_done_t``
     - Command completions in issue order, and the owner of the array issue slot.
   * - ``i_retry_valid``, ``i_retry``, ``o_retry_ready``
     - in, in, out
     - ``gj_retry_t``
     - Retry request. Ready is high in the cycle the retry Gram is loaded into the command
       register, and always while ``i_term`` is high.
   * - ``i_mat_free_valid``, ``i_mat_free_slot``
     - in
     - 1, 3
     - A matrix slot is free again.
   * - ``i_coef_done_valid``, ``i_coef_done_group``
     - in
     - 1, 9
     - The coefficients of a group are in the array, in group order.
   * - ``i_out_free``
     - in
     - 1
     - One output credit returned (one detection pass written).
   * - ``i_dma_idle`` to ``i_post_idle``
     - in
     - 1 each
     - Idle flags of the other units, used by the flush.
   * - ``o_array_phase``
     - out
     - ``phase_e``
     - Phase that owns the array issue slot, taken from ``i_pass_done.owner``.
   * - ``o_idle``
     - out
     - 1
     - No job work in flight, no request held and ``i_array_idle`` high. ``sq_jobq`` takes the
       next descriptor, and so starts a job or changes ``i_job``, only while it is high.

Stages and credits
------------------

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Resource
     - Held
     - Rule
   * - 16 channel slots
     - From the channel fetch until the filter command completes
     - Group ``g`` uses slot ``g mod 16``. A channel fetch is issued while fewer than 16 groups
       hold slots.
   * - 8 matrix slots
     - From Gram issue until ``i_mat_free_valid``
     - The lowest free slot is taken. A retry reuses the slot named in the request.
   * - 2 filter slots
     - From filter issue until the last detection pass of the group is issued
     - Group ``g`` uses slot ``g mod 2``. The slot is free once the last pass of group ``g - 2``
       is issued, because the array runs commands in order and that pass reads its filters before
       any later filter command drains.
   * - 768 sample words
     - From the sample fetch until the detection pass that reads the words completes
     - A fetch of one symbol of group ``g`` reserves ``12 * G_g * N / 16`` words (``6 * G_g``
       at N = 8) before it is requested. A completed pass returns the words of its elements.
   * - ``OUT_CREDITS`` passes
     - From detection issue until ``i_out_free``
     - One credit per detection pass.

The stage pointers are: next channel fetch, channel blocks landed, next Gram, coefficient groups
done, next filter, filters completed, next detection element, groups detected, next sample fetch
and samples landed. The assertion ``stage_order`` checks that no pointer passes the one it
depends on.

Fetches
-------

Channel and sample requests share ``o_fetch``. A channel fetch goes first while it is less than
four groups ahead of the sample fetches, otherwise samples go first. Sample fetches are issued in
(group, symbol) order into a ring: each fetch starts where the previous one ended, modulo 768,
so the symbols of a group are contiguous and a group follows its predecessor. ``sq_dma`` wraps
the words of a fetch at the end of the buffer in the same way.

Array commands
--------------

A command is loaded whenever the command register is empty or being accepted, with this priority:

1. Retry: a Gram with ``retry`` set, the group's own channel and matrix slots, outside stage
   order.
2. Gram of the next group whose channel has landed, if a matrix slot is free.
3. Filter of the next group whose coefficients are done, if its filter slot is free.
4. Detection pass of the current group, if its filter command has been issued, the samples of
   its elements have landed and an output credit is available.

Exactly one phase is loaded in any cycle. The assertion ``one_phase_issues`` checks it one cycle
later from the stage pointers: a command loaded into the command register has moved exactly the
position of its phase (Gram, norm pass, filter or detection, or the retry handshake for a retry),
and no position moves without a command. A detection pass takes
up to 2D elements of the current group. When the group ends before the fourth quadrant, the
remaining quadrants take the first elements of the next group if its filter has been issued and its
samples have landed, otherwise they stay empty. A pass never spans three groups. A pass that would
end its group with empty quadrants only because the next group's samples have not landed is held
while the scheduler or the array still has a command queued, so the samples get the rest of the
array's queue to land. The pass shape is computed in three register stages from the pointers, so
after every detection issue the next one waits three cycles, which is far shorter than a pass.

A retry waits at most for the command held in the scheduler to be accepted, which takes the
rest of the array's current pass and its queued command, under 150 cycles in the product. The
assertion ``retry_served_in_bound`` fails when a request waits 256 cycles. In the reference run
below the retry was served 22 cycles after it was requested.

Termination
-----------

While ``i_term`` is high no fetch or command is loaded, and retry requests are accepted and
dropped. A fetch request or command already held stays until it is accepted, because ``sq_dma`` and
``sq_array`` check that a request never changes before its handshake. ``sq_dma`` accepts and
discards fetches during termination. The scheduler then waits until it holds neither a fetch nor a
command and ``sq_dma``, ``sq_array``, ``sq_cvt``, ``sq_gj`` and ``sq_post`` are all idle, clears
the matrix slots, output credits, sample space and pass records, and pulses ``o_flush_done`` once.
Nothing more is issued until the next ``i_job_start``.

A job ends normally when every group has been detected and no pass is outstanding. A job with no
group ends at once without work.

Results
-------

``dv/array/tb_core.sv`` runs the scheduler and the array against behavioural models of ``sq_dma``
(random latency of 40 to 200 cycles, two beats per cycle shared), of the inversion path (420
cycles from the last Gram row, one inverse per 160 cycles, in group order, one retry) and of the
output path. The figures below are those of the suite ``array`` of ``make test`` (D = 16).

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Job
     - Cycles
     - Gram
     - Filter
     - Detection
   * - N = 64, L = 8, 273 groups, G = 1, S = 12
     - 97,757
     - 8,768
     - 9,872
     - 78,659
   * - N = 32, L = 8, 273 groups, G = 1, S = 12
     - 50,881
     - 4,368
     - 6,544
     - 39,366
   * - N = 16, L = 8, 273 groups, G = 1, S = 12
     - 44,332
     - 4,296
     - 2,184
     - 29,211

Cycles are counted from the job start to the last detection beat. The per-phase columns are the
cycles owned by each phase. The target for the first job is 110,592 cycles. The third job is bound
by the modelled inversion rate (273 x 160 cycles). The same testbench checks every Gram row and
every detected element bit for bit, a retry in the middle of the reference job, an abort and a
reset in the middle of a job, and a job started after each.

At the top level the reference job is the test ``ul_full`` (AXI latency up to 200 cycles, no other
throttling). ``dv/array/sq_sched_mon.sv`` can be bound into that build (``EXTRA_VFLAGS``) to split
the issue slot by owner and the idle cycles by cause. In such a run at seed 1 (``make -C dv/tb
EXTRA_VFLAGS=dv/array/sq_sched_mon.sv``, then ``bash dv/tb/run.sh ul_full``) the issue slot was
owned for 8,736 Gram, 10,880 filter and 79,814 detection cycles and idle for 1,786, and the job took
1,247 detection passes against 1,229 at the minimum.

The first detection pass starts 1,889 cycles after the job start, and 1,617 of the idle cycles fall
before it, waiting for the first channel blocks and for the coefficients of group 0. A sample fetch
of one symbol (48 words) takes 247 cycles on average from request to completion, so the 768-word
sample ring runs only about 1.3 groups ahead of detection. The passes that end a group short are
those whose next-group samples land after the array queue has drained. The filter cycles
include the 2,144 cycles in which a filter plane waits for the drain of the preceding detection
pass, which the admission cost bounds by its drain term (8 cycles per group at this shape).

With 70 % ready and valid on every AXI channel as well (``ul_full_backpressure``, seed 1 of ``make
test``) the job takes 125,399 cycles (JOB_CYCLES). The two read ports then carry at most 1.4 beats
per cycle, while the job reads about 166,000 beats (608 per group), so read bandwidth alone bounds
it near 119,000 cycles.

``tb_core`` also runs eight uplink jobs of random shape (N, L from 1 to 8, G, S, first resource
block and a retry in one job of three) at each size, and checks the admission bound group by group
with the cost monitor ``dv/tb/sq_tb_cost_mon.sv`` of the top-level testbench (verification
chapter, Monitors).

The timing of ``sq_sched`` is given in the implementation chapter (``make synth``).

Limitations
-----------

* A detection pass does not wait for a straddle when the next group's filter is late, and it
  waits for late samples only while the array has a command queued. A group that ends such a
  pass loses up to three quadrants of it.

Downlink
--------

A downlink group passes through

``FETCH_H -> DL_GRAM -> CVT_IN -> INV -> CVT_NORM -> NORM -> SCALE -> CVT_WRITE -> WRITE ->
PRECODE -> PACK -> WRITE_OUT``

with the layer symbols fetched beside it. ``NORM`` and ``WRITE`` are the two filter commands of
the group (``PH_DL_FILTER`` with ``DLF_NORM`` and ``DLF_WRITE``), and ``SCALE`` is the column scale
in ``sq_post``. Groups keep the uplink order rules, and the retry is the uplink retry with a
``PH_DL_GRAM`` command. The direction is taken from ``i_job.dir`` at ``i_job_start``.

Credits
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 34 42

   * - Resource
     - Held
     - Rule
   * - 16 channel slots
     - From the channel fetch until the write pass completes
     - As uplink. The norm pass, the write pass and a retry read the group's own slot.
   * - 8 matrix slots
     - From Gram issue until ``i_mat_free_valid``
     - As uplink. The slot is freed after the write load, which follows the norm pass.
   * - Coefficient loads
     - ``i_coef_done_valid`` twice per group
     - The first pulse of a group enables its norm pass, the second its write pass.
   * - 2 filter slots
     - From write-pass issue until the last precoding command of the group is issued
     - Group ``g`` uses slot ``g mod 2``. The norm pass needs no filter slot.
   * - 768 sample words
     - From the symbol fetch until the last plane command of the window that reads them completes
     - A fetch of one symbol reserves ``3 * Ls * G_g / 4`` words, ``Ls = max(Lp, 4)``.
   * - ``DL_OUT_CREDITS`` (8)
     - From precoding issue until ``i_out_free``
     - One credit per precoding command. A command drains 16 lines in 16 cycles, and the loop
       from issue to ``i_out_free`` takes about 80 cycles, so the four uplink credits would hold
       precoding at about 0.77 of the array rate at N = 64.

The coefficient pulses of the downlink alternate between the norm load and the write load of
consecutive groups, because the inversion engine holds its read-out port on a group until the
write load has read it. One toggle therefore tells the two loads apart, and the pointers of norm
loads, norm passes, write loads and write passes each advance in group order. The assertion
``downlink_stage_order`` checks that no norm load passes a Gram, no norm pass passes its load and
no write load passes its norm pass.

Because the read-out port stays on one group through its norm pass, groups leave the engine at
most once per read-out, however many matrix slots hold finished inverses. Admission charges the
read-out as the inversion cycles of the group (interface chapter, Admission).

Array commands
~~~~~~~~~~~~~~

A command is loaded with this priority:

1. Retry: a ``PH_DL_GRAM`` with ``retry`` set, outside stage order.
2. DL Gram of the next group whose channel has landed, if a matrix slot is free.
3. Norm pass of the next group whose norm load is done.
4. Write pass of the next group whose write load is done, if its filter slot is free.
5. Precoding command of the current window, if the window's filter commands have been issued, its
   symbols have landed and an output credit is available.

A window holds up to D pass elements at ``N >= 16`` and 2D at ``N = 8``, taken as the uplink
detection pass takes its elements, with the next group straddled at column-half granularity (D/2
elements) or, at ``N = 8``, at quadrant granularity. Each window is issued as ``P`` commands,
plane 0 first, and ``array_dl_cmd_t.plane`` names the plane. The hold that lets late samples of
the next group land applies to the first plane command of a window only, so that all planes of a
window cover the same elements. ``smp_base`` is the ring word holding ``elem_first`` and
``smp_base_next`` the word holding element 0 of ``group_next``. Element ``e`` of a group lies
``Ls * e / 16`` words after the group's first symbol word, which is a whole word for every window
start because windows and straddles start on multiples of D/2 elements.

The window shape is computed once, by the uplink shape stages, and plane 0 is issued from it. The
stage pointers advance with plane 0, and a copy of the command issues planes 1 to ``P - 1`` with
only the plane changed, while the shape stages already work on the next window. Because the
pointers have moved on, a write pass of group ``g`` also waits while the copy still holds planes
of a window of group ``g - 2``. Other commands can be loaded between the planes of a window.

Norm passes, write passes and precoding commands each take an entry in the pass queue (8 entries,
which also bounds their issue), because their completions return in issue order. A write-pass
entry frees the group's channel slot. The entry of the last plane of a window returns the
window's sample words and counts the groups that the window ends, so a group is precoded once
every plane of its last window has completed.

The retry bound holds in the downlink. The longest downlink command is a DL Gram or a filter pass
of at most 80 cycles, so the two commands ahead of a retry take less than the 256 cycles of
``retry_served_in_bound``. The bound scales with the cell count, ``256 * (16 / D)^2``, which is
4,096 cycles at D = 4. There the longest commands are the DL Gram and the filter passes of N = 64
and L = 16, at most 1,025 cycles each, and an uplink detection pass of 256 cycles.

Job switch and end
~~~~~~~~~~~~~~~~~~

A downlink job ends when every group's last precoding command has completed. Jobs never overlap,
so at a switch from uplink to downlink (or back) the scheduler receives ``i_job_start`` only after
the previous job's last record response. Output backpressure then only delays that start, and the
new job starts from empty pointers, so nothing of either job is lost.

The record response can still come before the previous job's last pass has left the array. A
detection pass ends at its last fold that holds elements (array chapter, Passes), but a precoding
command at D = 4 and N = 8 runs all four folds, and a pass can still be draining its last beats.
``o_idle`` therefore waits for ``i_array_idle``, and the next job starts only when the last pass
has drained, so no command of one job runs under the next. The top-level test
``d4_switch_fold_tail`` ends three uplink jobs whose last pass has folds without elements, each
followed by a downlink job, and fails if a job starts with a command in the sequencer. At
``i_job_start`` the pass queue is empty, its entries are cleared and the output credits move by
the difference between the two directions' totals. ``sq_post`` drops a drain beat whose epoch or
direction is not that of the running job and returns the pass's output credit when it drops the
beat that ends the pass, so the credit account does not depend on the epoch filter. The assertion
``sample_space_back_at_end`` checks that every sample word has been returned when a job ends, and
``credits_home_when_quiet`` checks that every output credit of the direction is back whenever no
pass has been in the command register, ``sq_array`` or ``sq_post`` for two cycles, between jobs or
inside one, outside a termination.
Termination is the uplink flush, with ``sq_post``'s column-scale state among the idle conditions.

``o_array_phase`` reports ``PH_DL_GRAM``, ``PH_DL_FILTER`` (both passes) and ``PH_PRECODE``, which
``sq_csr`` counts in CNT_DL_GRAM, CNT_DL_FILTER and CNT_PRECODE. The phase is the owner that
``sq_array`` reports in ``i_pass_done.owner`` for the command it is issuing.

Ownership
~~~~~~~~~

The helper ``owner_ok`` is true when the command loaded in the previous cycle has moved exactly
the position of its phase (``load_in_stage``, the property of ``one_phase_issues``, from registered
copies of the positions), when the command held for the array belongs to the direction of the
running job, and when the window copy is empty or holds a precoding command of a downlink job.
``formal_one_owner`` asserts it as one expression under ``FORMAL``, and ``one_owner`` is the same
property in simulation. The proof adds that the three shape stages hold a zero element count only
for an empty rest of the group, without which the induction step fails on a detection issue that
moves no position from a state that no reset sequence reaches. The proof
(SymbiYosys with ``dv/array/sq_sched.sby``, part of ``make formal``)
runs ``sq_sched`` at D = 4 together with ``sq_array_seq`` and the operand line that returns its
completions. It also proves that the owner the array reports is the phase of the operation it
issues and that no command issues before the previous one has issued its last operation. It
passes by k-induction at depth 4. Without the window term the induction step fails on a state
with an open window in an uplink job, which no reset sequence reaches. The verification chapter
(Formal proofs) gives the assumptions.

``formal_owner_in_direction`` proves in the same run that ``i_pass_done.owner`` is idle or a
phase of the running job's direction, with the strengthening assertion that the queued and the
active command of the sequencer belong to that direction. It holds because a job starts only on
an idle array (Job switch and end). ``owner_in_direction`` is the same check in simulation.

Downlink results
~~~~~~~~~~~~~~~~

The testbench ``dv/array/tb_sched_dl.sv`` runs ``sq_sched`` alone against behavioural models of
``sq_dma`` (40 to 200 cycles per fetch, in order per kind), of ``sq_array`` (one command at a time
with at most one more accepted, the owner reported while a command runs, completions 20 cycles
after its end), of ``sq_cvt`` and ``sq_gj`` (300 cycles from the Gram to the inverse, one read-out
port that holds a group from its norm load until its write load, the coefficient store of the
array chapter), of the column scale (120 cycles after the norm pass) and of the output path (one
credit returned 20 to 60 cycles after each completion, 400 to 900 under backpressure). It is run
with ``dv/array/run_sched_dl.sh`` at D = 16 and D = 4. The scheduler with its ports, the job shape
and the job start come from ``dv/array/sq_tb_sched_dut.svh``, which ``tb_core`` includes as well.
Every command and fetch is checked when it is accepted:

* Stage order of every group (channel fetch, landing, DL Gram, norm load, norm pass, its
  completion, write load, write pass, first and last precoding command, completion), checked
  again at the job end.
* Matrix, channel and filter slots, output credits and the 768-word sample ring, with the ring
  position of every symbol fetch and of every window.
* Windows, with elements covered once and in order, window size and straddle granularity, samples
  landed, and ``P`` commands per window with identical fields and planes 0 to ``P - 1`` in order.
* The owner against the running command and the job direction (``owner_of_job``,
  ``owner_is_running_command``), and the assertions of ``sq_sched``.
* The job end after the last precoding completion, with nothing left in the array or the
  inversion model.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Job (D = 16)
     - Result
   * - 64 x 16, G = 1, S = 2, 12 groups, retry of group 3
     - 96 plane commands, retry served 153 cycles after the request while the array refused
       commands for 250 cycles around it
   * - 16 x 4, G = 2, S = 3, resource blocks 5 to 40
     - 90 windows, partial last group
   * - 8 x 2, G = 1, S = 1, retry of group 7
     - 31 windows of up to 32 elements
   * - 32 x 8, G = 4, S = 1; 64 x 1, G = 1, S = 3; 16 x 12, G = 2, S = 5
     - All elements covered
   * - 64 x 16, G = 2, S = 6, 20 groups, retry of group 9
     - 720 plane commands, sample ring full (768 words) and wrapped
   * - Termination of a 64 x 16 job after 6,000 cycles, then a 32 x 16 job
     - 15 windows issued, one flush pulse, nothing issued after it
   * - Uplink 16 x 4 under output backpressure, then downlink 64 x 8
     - Downlink started 769 cycles after the uplink job end, when its last credit had returned

At D = 4 the model's downlink Gram and filter passes take 16 times their D = 16 length, as the
folded array does. The D = 4 run has a 64 x 16 job of 8 groups with a retry of group 3, whose
Gram was served 855 cycles after the request (bound 4,096), a 16 x 12 job with G = 2 and S = 2,
and the other shapes above with ``L <= 4``, including a 32 x 4 job of 20 groups with ``S = 14``
(6,720 plane commands, ring wrapped). Both sizes pass every check (13,227 and 62,997 checks, suite
``sched_dl`` of ``make test``). The other retries of the bench wait 1 to 7 cycles at D = 16 and up
to 151 cycles at D = 4. Cycle counts of this bench come from its models and are not performance
figures.
