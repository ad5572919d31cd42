Gauss-Jordan engine
===================

``sq_gj`` inverts up to eight complex binary32 matrices of up to 16 x 16 at a time by Gauss-Jordan
elimination with partial pivoting, following the rules of the numerics chapter bit for bit. Each
matrix lives in its own slot. Four complex multiply-subtract lanes are shared by all slots through
a round-robin issue arbiter, so while one matrix waits for its pivot, its reciprocal or the drain of
its last write-backs, the lanes serve the others. Inverses leave the engine strictly in tag order,
each one twice, first to the factor unit and then to the conversion unit.

The split into pivot search, normalization and elimination follows the Gauss-Jordan dissertation
(section 4.2, implementation of the Gauss-Jordan algorithm), and the singular flag on a failed
pivot follows the MIMO matrix inversion thesis (section 1.5, Project Overview).

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``sq_gj``
     - Loading, issue arbiter, lane pipeline and write-back, retry allowance and request,
       retirement order.
   * - ``sq_gj_slot``
     - One per slot: slot state, header, step counter, pivot candidate, permutation tables, the
       normalized pivot row and the issue position.
   * - ``sq_gj_store``
     - Slot storage, 32 one-read one-write register files behind ``sq_ram_1r1w``.
   * - ``sq_gj_pivot``
     - Threshold test, reciprocal of ``|p|^2`` and the inverse pivot ``conj(p) / |p|^2``, shared
       by all slots.
   * - ``sq_gj_mag2``
     - Magnitude squared of a pivot candidate. One sits on the load path and one on the
       write-back path.
   * - ``sq_gj_rdout``
     - Read-out through the permutation tables with a four-entry output queue.
   * - ``sq_gj_rr``, ``sq_gj_pipe``
     - Round-robin arbiter and a flushable valid/data delay line.
   * - ``sq_gj_pkg``
     - Slot states and the binary32 compare and sign-flip helpers. It must be compiled after
       ``sq_pkg`` and before the other ``sq_gj`` files.

The binary32 operators are ``sq_fp_cmsub`` (four lanes), ``sq_fp_mul`` and ``sq_fp_add`` (two
magnitude units and the inverse pivot) and one ``sq_fp_recip``.

The parameter ``LANES`` (default 4) sets the lane count and the number of banks per slot. It must
be 2 or 4. The figures below are for 4, and the sweep repeats the functional tests at 2.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_term``
     - in
     - 1
     - Termination flush (below).
   * - ``i_job``
     - in
     - ``job_t``
     - Job fields. The direction routes the read-out, and ``retry_max`` is the job's retry
       allowance.
   * - ``i_job_start``
     - in
     - 1
     - One-cycle pulse at the start of a job. It clears the count of granted retries.
   * - ``i_mat_valid``, ``i_mat``, ``o_mat_ready``
     - in, in, out
     - ``gj_mat_t``
     - Matrix header. Ready is high when ``i_term`` is low and the addressed slot is free or
       waiting for its retry.
   * - ``i_elem_valid``, ``i_elem``, ``o_elem_ready``
     - in, in, out
     - ``gj_elem_t``
     - Matrix elements. Ready is high when ``i_term`` is low.
   * - ``o_rd_post_valid``, ``o_rd_cvt_valid``, ``o_rd``
     - out
     - ``gj_rd_t``
     - Inverse read-out. Pass 0 uses the first valid, pass 1 the second. Both are high together
       only for pass 0 of a downlink inverse (below).
   * - ``i_rd_post_ready``, ``i_rd_cvt_ready``
     - in
     - 1
     - Ready of the factor unit (pass 0) and of the conversion unit (pass 1).
   * - ``o_retry_valid``, ``o_retry``, ``i_retry_ready``
     - out, out, in
     - ``gj_retry_t``
     - Retry request with group and slot, held until accepted.
   * - ``o_mat_free_valid``, ``o_mat_free_slot``
     - out
     - 1, 3
     - One-cycle pulse when the last pass-1 element of a slot is accepted.
   * - ``o_lanes_busy``
     - out
     - 3
     - Lanes receiving operands this cycle (0 to 4).
   * - ``o_retry_event``
     - out
     - 1
     - One-cycle pulse per accepted retry request.
   * - ``o_idle``
     - out
     - 1
     - Every slot is free.

Loading
-------

A header names the slot, its tag, group, epoch, dimension ``n`` (1 to 16), threshold, loading
``lambda`` and the retry, singular and reference-floor flags. Exactly ``n * n`` elements follow
for every header, also when ``singular`` is set. Elements carry their slot, row and column, so the
loads of different slots may interleave, and the element with ``last`` set must come last. Each
element is written into the slot storage in the cycle it is accepted, and the elements of column 0
also go to the load-side magnitude unit, which finds the pivot of step 0 while the matrix loads.
The slot asks for its first pivot ten cycles after its last element, when the last column-0
candidate has been compared.

A header with ``singular`` set is not inverted. Its elements are accepted and dropped, and the slot
delivers a zero inverse with ``singular`` and ``ref_floor`` as given in the header.

A header may only address a slot that is free (``retry`` clear) or a slot whose retry request was
accepted (``retry`` set). Any other header is held off by ``o_mat_ready`` and fires an assertion,
because the producer must track the slots through ``o_mat_free_valid`` and ``o_retry_valid``.

Slot storage
------------

Each slot has four banks (one per lane) of 64 words of 64 bits, one ``sq_ram_1r1w`` each (the
64 x 64 register-file macro in ASAP7). Element ``A[i][j]`` is kept in bank ``j mod 4`` at word
``4 i + floor(j / 4)``, so the four elements of columns ``4g`` to ``4g + 3`` of row ``i`` sit at
the same word of the four banks of the slot.

The lanes work on one *group* per cycle: up to four consecutive columns ``4g .. 4g + 3`` of one
row of one slot. The issue rule is that a cycle issues at most one group, and that a group reads
word ``4 i + g`` of every bank of its slot and writes the results back to the same word exactly
12 cycles later. A bank therefore sees at most one lane read and one lane write per cycle, which
its two ports serve without conflict. A slot only takes lane work while it is normalizing or
eliminating, and it leaves those states only when its last write-back has landed. Loading writes
only slots that are loading, and read-out reads only the slot that is retiring, so neither ever
meets the lanes on a bank. No arbitration between lanes, loading and read-out exists.

The pivot row of the active step and its multiplier column are held in registers. The normalized
pivot row (16 complex values per slot) feeds the ``b`` operands of elimination, four per cycle.
The multiplier of the current row is taken from the storage read of the group that holds column
``k`` and kept in one register per slot, because that group is always issued first in its row.

Step sequence
-------------

Every step ``k`` runs the same way in a slot.

1. Pivot. The candidate with the largest ``mag2`` (unsigned compare of the patterns, lowest row on
   a tie) is already known. The slot asks the pivot unit, which grants one slot per cycle, tests
   ``mag2 <= thresh`` one cycle later and otherwise starts the reciprocal. The inverse pivot
   ``(fmul(pr, rr), fmul(-pi, rr))`` returns 24 cycles after the grant. ``perm[k]`` and its
   inverse table are written at the grant.
2. Normalization. The pivot row is issued as ``ceil(n / 4)`` groups. The lanes compute
   ``cmsub(-0, A[r][j], inv)`` and the write-back flips the sign of both parts unless the part
   is NaN. Because ``fsub(-0, x)`` is ``-x`` for every ``x`` including the zeros, this equals
   ``cmul(A[r][j], inv)`` bit for bit. Column ``k`` is written with ``inv`` itself. The results
   also fill the slot's pivot row registers.
3. Elimination. Rows ``i != r`` are issued in increasing order, ``ceil(n / 4)`` groups each,
   starting with the group that holds column ``k`` and wrapping round. Column ``k`` uses
   ``cmsub(+0, mult, inv)``, every other column ``cmsub(A[i][j], mult, pivotrow[j])``.
4. Candidates. As column ``k + 1`` of a row that has not been a pivot row leaves the lanes, its
   magnitude squared is computed and compared with the slot's best candidate. When the last
   write-back of the step is in, the pivot of step ``k + 1`` is known, so pivot search takes no
   lane cycle.

After step ``n - 1`` the slot is done and waits for its turn to retire.

.. list-table:: Lane pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - Issue arbiter grants one slot, the slot advances its position.
   * - t + 1
     - Storage read of the group, pivot row operands.
   * - t + 2
     - Storage data, multiplier capture, operand select.
   * - t + 3 to t + 11
     - ``sq_fp_cmsub`` (``FP_CMSUB_LAT`` = 9).
   * - t + 12
     - Normalization sign flip and ``inv`` on column ``k``, write-back register.
   * - t + 13
     - Storage write, candidate into the write-back magnitude unit. A normalization group
       retires from the slot's count.
   * - t + 20
     - Candidate compared with the slot's best. An elimination group retires.

A slot switches from normalization to elimination, and from elimination to the next pivot, in the
cycle after its last group has retired, so the per-step overhead of one slot is about 60 cycles
(24 for the pivot, 14 and 21 for the two drains, and the state changes). That time is hidden as
long as other slots have groups ready.

Retry and retirement
--------------------

A failed threshold test stops the slot. If its header had ``retry`` set, the slot delivers a zero
inverse with ``singular`` and ``retried`` set. A failed first inversion waits in FAIL until its
retry is decided.

Retries are granted in tag order against the allowance ``i_job.retry_max``. Slots finish their
first inversions out of tag order, so the engine keeps a first-outcome pointer beside the
retirement pointer. The pointer holds the next tag whose first outcome has not been taken, and it
takes that tag in the cycle its slot has finished the first inversion (DONE, also for a singular
header, or FAIL). A failed slot taken by the pointer is granted its retry when fewer than
``retry_max`` retries have been granted since ``i_job_start``, and the count goes up by one.
Otherwise the slot is denied and goes to DONE with a zero inverse, ``singular`` set, ``retried``
clear and the ``lambda`` of its header. A group at the reference floor passes the pointer without
counting. Comparing the count with ``retry_max`` gives the same grants as with
``min(retry_max, n)``, because a job never has more failed groups than groups.

The read-out has no flag of its own for a denied group. The record sequencer in ``sq_post`` sets
RETRY_DENIED for a singular group with neither RETRIED nor REF_FLOOR, which only a denied group
can be.

A granted slot moves to RETRY and requests its retry. One request at a time is presented on
``o_retry`` (round robin over granted slots) and held until ``i_retry_ready``. The slot then waits
in RELOAD for a header with ``retry`` set and reloads.

Inverses retire strictly in tag order. The engine keeps the next tag to retire. A done slot whose
tag equals it, and whose tag the first-outcome pointer has taken, starts the read-out, and the tag
advances when the last pass-1 element is accepted. The second condition costs one cycle when a
slot reaches DONE at both pointers at once. Both tag sequences need no fixed start value, because
a header accepted while every slot is free sets both pointers to its own tag. The conversion unit
uses the low eight bits of the group index, which starts again at 0 in every job. Tags are 8-bit
and wrap, and a retry keeps its tag, so a failed slot holds back every later tag until its retry
is decided and, when granted, inverted.

Read-out
--------

The inverse is read as ``B[k][j] = A[perm[k]][q]`` with ``perm[q] = j``, in row-major order, one
element per cycle from the slot's banks, through a four-entry queue. Pass 0 goes out with
``o_rd_post_valid`` and pass 1 with ``o_rd_cvt_valid``. Either consumer may stall, and ``o_rd``
holds its value while the valid is high and ready is low. After the last pass-1 element the slot
is freed with one ``o_mat_free_valid`` pulse. The fields ``retried``, ``singular``, ``ref_floor``,
``lambda``, ``epoch``, ``tag`` and ``group`` are taken from the header that the inverse belongs to.

Termination and reset
---------------------

``i_term`` clears every slot, the lane and pivot pipelines, the retry request, the read-out queue
and the tag sequence at the next clock edge. No ``o_mat_free_valid`` pulse is given for a flushed
slot, also not in the cycle of ``i_term``. Headers and elements are not accepted while ``i_term``
is high, and both are accepted again in the next cycle. Reset does the same, and a header
presented in the first cycle after ``i_rst_n`` rises is accepted.

Throughput
----------

From the bank mapping, one group of four lanes per cycle gives ``n * n * ceil(n / 4)`` lane cycles
per inverse (``n`` steps of ``ceil(n / 4)`` normalization groups and ``(n - 1) * ceil(n / 4)``
elimination groups). Loading takes ``n * n`` cycles of ``i_elem`` and read-out ``2 * n * n``
cycles of ``o_rd`` plus about four cycles between inverses, and neither takes a lane cycle. The
batch interval is therefore at least the largest of these:

.. list-table::
   :header-rows: 1

   * - n
     - Lane cycles
     - Read-out cycles
     - Bound
     - Target
   * - 8
     - 128
     - 132
     - 132
     - 160
   * - 16
     - 1,024
     - 516
     - 1,024
     - 1,200

At 8 x 8 the eight slots must also cover each other's latency. A slot lives for about
``8 * interval`` cycles, of which loading, read-out and eight steps of about 76 cycles take about
800, and the rest is spent waiting for the lanes or for its turn to retire. The measured interval
therefore sits above the bound.

Measured with ``make -C dv/gj test`` (logs ``build/gj/batch8.log`` and ``build/gj/batch16.log``),
over whole rounds of eight retirements after the first 24, with both consumers always ready:

.. list-table::
   :header-rows: 1

   * - Batch
     - Inverses
     - Interval (cycles)
     - Target
     - Lane busy
   * - 8 x 8
     - 128
     - 143.1
     - 160
     - 89.5 %
   * - 16 x 16
     - 160
     - 1,019.6
     - 1,200
     - 100.0 %

The 16 x 16 batch is lane-bound. Its figure comes out a little below the 1,024 lane cycles
because slots finish in bunches and the window cannot start and end in exactly the same phase.

Accuracy
--------

Hermitian positive-definite matrices with condition number 100 (a random unitary times eigenvalues
between 1 and 100, both ends present, scaled by a random factor between 0.01 and 10) are inverted
for ``n`` from 1 to 16. The residual ``||XG - I||_F / sqrt(n)`` must be at most 2^-12. Mean error
and mean square error against a double-precision inverse follow the method of the Gauss-Jordan
dissertation (section 5.1, the GJ-Pivô_A and GJ-Pivô_B algorithms): the mean of ``|x - x_ref|``
and of ``|x - x_ref|^2`` over all elements of all matrices of one size.

Measured with ``make -C dv/gj test`` (table in ``build/gj/accuracy_table.log``), eight matrices per
size, every size within the limit:

.. list-table::
   :header-rows: 1

   * - n
     - Largest residual
     - Mean error
     - MSE
   * - 1
     - 1.1e-07
     - 9.6e-07
     - 2.2e-12
   * - 2
     - 5.3e-06
     - 5.1e-04
     - 1.4e-06
   * - 4
     - 3.4e-06
     - 5.4e-04
     - 1.3e-06
   * - 8
     - 3.1e-06
     - 1.5e-04
     - 1.3e-07
   * - 12
     - 2.8e-06
     - 3.8e-04
     - 4.8e-07
   * - 16
     - 2.3e-06
     - 3.8e-05
     - 1.1e-08

The inverse elements reach 10,000 at the smallest scale, which sets the size of the mean error.
``make -C dv/gj sweep`` repeats the table with 64 matrices per size (largest residual 5.8e-06 over
all 1,024 matrices), runs the stall test on eight more seeds and repeats the functional tests with
``LANES`` = 2.

Downlink
--------

Loading, inversion, the retry and retirement are the same in both directions. Only the routing of
the two read-outs changes, and the read-out order (pass 0, then pass 1, both row-major through the
permutation tables) stays as it is.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Pass
     - Uplink
     - Downlink
   * - 0
     - ``sq_post`` (factors)
     - ``sq_post`` (table entry, flags, ``lambda``) and ``sq_cvt`` (norm load) together
   * - 1
     - ``sq_cvt`` (filter load)
     - ``sq_cvt`` (write load)

The read-out latches ``i_job.dir`` when a retirement starts. In a downlink pass 0 both valids are
raised for the element at the head of the output queue. Each consumer takes the element once:
after its handshake its valid drops, and the element leaves the queue when both have taken it,
possibly in different cycles. Neither valid depends on the other consumer's ready, and ``o_rd``
holds its value until both handshakes are done.

Pass 1 of a downlink inverse waits on ``i_rd_cvt_ready``, which ``sq_cvt`` raises for a write load
only once ``sq_post`` has delivered the column scales of the group. The engine does not watch the
column scale itself. Its read-out port therefore stays on the group from the norm load until the
write load, and later inverses wait in their slots, as the conversion chapter describes. The slot
is freed, and the tag advanced, after the last pass-1 element as in the uplink.

In the uplink the routing is unchanged: pass 0 leaves on ``i_rd_post_ready`` alone and pass 1 on
``i_rd_cvt_ready`` alone. The assertions ``both_only_downlink_pass0`` and ``taken_only_downlink``
check that an element goes to both consumers, or is taken by one of them only, in a downlink pass
0 alone.

The unit testbench drives ``i_job`` as an uplink job. The routing of both directions is tested on
``sq_gj_rdout`` alone by ``dv/array/tb_gj_rdout_dl.sv`` (run by ``dv/array/run_sched_dl.sh``). It
reads out matrices of 1 to 16 rows through random permutations, with both consumers always ready,
with random readiness, with either consumer ready one cycle in ten, with a zero inverse, and an
uplink read-out after a downlink one. Every element is checked at each consumer for its position
and its value, pass 0 must reach both consumers of a downlink read-out, and the direction must hold
from the start of a retirement even when ``i_dl`` changes after it. The whole engine runs downlink
jobs only in the top-level tests.

Verification
------------

The unit testbench (``dv/gj``) plays the conversion unit, the scheduler, the job queue and both
consumers. Every inverse is compared bit for bit with ``sq_model_gj`` of the reference model over
DPI, including a zero inverse after a second failure, and every read-out element is checked for its
order, tag, group, epoch, flags and ``lambda``. The testbench grants retries itself from the
allowance rule of the interface chapter (``+retry_max``, 8 unless given), expects a denied group as
a zero inverse with ``singular`` set and ``retried`` clear, and fails on a retry request for a
denied group.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - accuracy
     - 128 positive-definite matrices, ``n`` 1 to 16, accuracy table.
   * - batch8, batch16
     - Back-to-back batches filling all slots, interval and lane-busy fraction.
   * - singular
     - Two identical columns, retried with the same matrix (second failure, zero inverse), a
       singular header, two identical columns retried with loading.
   * - directed
     - Hadamard and permutation matrices (exact ties in the pivot search and exact zeros), a
       magnitude exactly at the threshold, NaN, infinite, overflowing and subnormal elements, a
       matrix whose pivots flush to zero.
   * - singular_batch
     - 24 matrices of 8 x 8 with a singular one at position 10. The retry is accepted while all
       eight slots are taken, which the test checks.
   * - allowance
     - Twelve matrices of 2 x 2 to 16 x 16 with eight failing first inversions, one reference
       floor header and three regular matrices, run as one job at allowances 0, 1, 3, 8 and 511.
       Large matrices that fail at their last step come before small ones that fail at step 1, so
       the failures finish out of tag order, which the test checks. Granted groups must be
       retried and denied groups delivered as zero inverses with their first ``lambda``, and the
       number of retry requests must equal ``min(allowance, 8)``.
   * - allowance_stall
     - The allowance set at allowance 3 with both consumers stalling, gaps between elements and a
       delayed retry answer.
   * - stall
     - Mixed sizes with both consumers stalling at random, gaps between elements and a delayed
       retry answer.
   * - term, reset
     - Flush or reset after five retirements, then a new job whose header comes in the first
       cycle after.
   * - term_at_free
     - Flush in the cycle of the last pass-1 handshake of a matrix, which must give no free
       pulse.
   * - mismatched_header
     - A retry header for free slot 3 offered from the first cycle after reset, which must be
       held off for 24 cycles with the slot left free, then a job of the directed set. No header
       may be taken against the state of its slot.

Assertions cover retirement in tag order (also as a one-expression assertion over helper registers,
``formal_retire_in_tag_order``, compiled when ``FORMAL`` is defined), first outcomes taken in tag
order and none skipped, retirement only behind the first-outcome pointer, the count of granted
retries within ``retry_max`` (also as ``formal_grants_within_allowance``), retry requests never
more than the grants, a retry decided only for a failed first inversion and accepted only for a
granted slot, an accepted retry moving its slot to RELOAD in the next cycle, at most one retry
event each time a slot enters RETRY, headers in tag order, a first-attempt header only for a free
slot and a retry header only for a slot whose retry was accepted, no bank conflict in the slot
storage, no lane read of a word written in the same cycle, loading and read-out never on a slot
that has lane work, ``o_rd`` and ``o_retry`` held while stalled, the operator latencies, each
output of a delay pipe exactly its depth after its input, the pivot candidate and the per-slot
count of groups in flight (at most 20, the lane latency from issue to retirement).
