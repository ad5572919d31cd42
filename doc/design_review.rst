Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Each finding was worked through a concrete case. The fixes are part of the specification
(interface and numerics chapters) and of the microarchitecture. A second reading of the plan
added the cases S1 to S5.

The last column names the test or run that covers each finding. "Not covered yet" means that no
test exercises the case today; the case is then in the test plan of the verification chapter.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Covered by
   * - R1
     - high
     - The pivot test compared ``|p|^2`` (amplitude to the fourth) with a threshold times the
       largest diagonal (amplitude squared), so flagging depended on received power, and an
       all-zero ZF channel was never flagged and took the reciprocal of zero.
     - The test is ``|p|^2 <= t * ref^2`` with a dimensionless ``t``. A reference at or below
       REF_FLOOR goes straight to the singular path.
     - Not covered yet.
   * - R2
     - high
     - DL precoding sums over layers in one accumulator, so per-layer block exponents of B'
       sent a weak layer out several dB too hot.
     - In DL the drain shifts each filter column by its layer's exponent before rounding, so
       the precoder leaves the drain in one common scale.
     - Not covered yet (downlink not built).
   * - R3
     - high
     - A filter pass after an APPLY pass overwrote the shadow accumulators before the APPLY
       drain ended, and the filter store could not absorb the drain rate.
     - No pass copies into the shadow before the previous drain ends. The filter store takes
       one drained word per cycle. The admission cost counts the extra cycles.
     - Not covered yet.
   * - R4
     - high
     - A pivot failure of one group while the later groups hold every other matrix slot
       deadlocked in-order retirement.
     - The retry is a separate highest-priority array request that reuses the group's own
       channel and matrix slots and is served within a bounded time.
     - Not covered yet.
   * - R5
     - high
     - After a retry the ZF SINR formula reported a high SINR for two identical users, and a
       second failure or an all-zero DL RZF group divided by zero.
     - One uplink factor formula for any loading. Singular groups get zero factors and B' = 0.
       Floors on ``mu`` and on denominators, SINR saturation, and specified results of every
       operator for special inputs.
     - Not covered yet.
   * - R6
     - high
     - An abort during a retry, or a read error before a group's later passes, stopped issue
       but flushed nothing, so retirement and record writing hung. An abort while idle had no
       defined outcome.
     - Termination is a flush followed by in-order records of the remaining groups. Job epochs
       drop stale results. An abort while idle only clears ENABLE and discards a fetched
       descriptor.
     - Not covered yet.
   * - R7
     - high
     - An error response to a record write had no defined outcome.
     - Status BUS_ERROR with channel "record write". A record write is issued exactly once per
       group and never reissued.
     - Not covered yet.
   * - R8
     - high
     - A reset of the block alone left half-sent write bursts and stale read beats whose IDs a
       new job reused.
     - ``i_rst_n`` is ARESETn of every AXI interface and PRESETn, so the interconnect resets
       with the block. STATUS.IDLE supports a clean stop. Every R and B ID must match an
       outstanding tag (assertion).
     - Not covered yet.
   * - R9
     - medium
     - The budget claimed that a 273-PRB DL 64 x 16 job is refused only from 12 symbols, while
       its inversion cycles alone exceed the limit.
     - Budget corrected. No requirement changes.
     - Not covered yet.
   * - R10
     - medium
     - Slot storage with one macro per slot collided lane write-backs with lane reads and
       halved the lane rate.
     - One-read one-write register-file banks, the pivot row and multiplier column in
       registers, loading and read-out in free port cycles.
     - Not covered yet.
   * - R11
     - low
     - The admission cost undercounted groups that end mid-quadrant, single-symbol jobs and
       drain-bound passes at N = 8.
     - Groups are rounded up to whole quadrant slices and every pass is counted at its real
       length.
     - Not covered yet.
   * - S1
     - high
     - Uplink filter rows rounded at one fixed position leave weak rows with 32 to 64 LSB at a
       channel level of 2^-6, which costs 1 to 3 dB of SINR, while the record still reports
       the ideal SINR.
     - Every uplink filter row has its own exponent ``g_k``, derived from the row norm
       ``d_k^2 (B_kk - lambda s_k)`` that the factor unit already computes, applied in the
       filter drain and undone in the output shift.
     - Not covered yet.
   * - S2
     - high
     - In DL after a retry with an absolute loading, ``B_jj - lambda s_j`` cancels in binary32
       and the column scale is wrong by 6 dB or the layer is muted.
     - Retry loading is a fraction (RETRY_LOAD) of the largest Gram diagonal. The downlink
       column norms will be taken from the wide filter accumulators at the drain.
     - Not covered yet (downlink not built).
   * - S3
     - high
     - A descriptor fetched before an abort ran after software had rebuilt the ring.
     - A fetched descriptor is discarded whenever ENABLE clears or an abort is accepted, and is
       fetched again from RING_TAIL on enable. An aborted job advances RING_TAIL.
     - Not covered yet.
   * - S4
     - high
     - Admission checked each job alone, so two jobs of one slot could together exceed its
       budget.
     - The descriptor carries a slot number, and the costs of consecutive jobs with the same
       slot number add up against the limit.
     - Not covered yet.
   * - S5
     - none
     - The case assumed that ASAP7 offers only one-port macros for the Gauss-Jordan slots.
     - No change. The platform's fakeregfile macros have one read and one write port, and the
       slot storage is built on them.
     - Not applicable.
