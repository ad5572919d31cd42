Factor and output unit
======================

``sq_post`` finishes each uplink group. Its factor engine reads the first read-out of the inverse
and computes the per-layer bias factor, SINR, filter exponent and output shift. Its output path
rounds the detection drain to Q4.12, packs it into the layout of ``x`` and writes it through the
DMA. Its record sequencer writes one record per group in group order. A group table links the
three: it keeps what the record and the output shift need from the factors of a group until the
group's record is issued. The arithmetic follows the numerics chapter (sections Factors and
Detection and output) and the memory images follow the interface chapter (sections Data in
memory and Job completion).

The unit contains ``sq_post_factor``, ``sq_post_round``, ``sq_post_pack`` and ``sq_post_record``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_job``, ``i_job_start``
     - in
     - ``job_t``, 1
     - Running job and its start pulse, which clears the group table and the record state.
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - MMSE_FLOOR register.
   * - ``i_term``, ``i_term_status``, ``i_flush_done``
     - in
     - 1, ``status_e``, 1
     - Termination (held high until the job ends), its record status, and the end of the flush.
   * - ``i_rd_valid``, ``i_rd``, ``o_rd_ready``
     - in
     - ``gj_rd_t``
     - First read-out of the inverse, row-major.
   * - ``o_fac_valid``, ``o_fac``, ``i_fac_ready``
     - out
     - ``factor_t``
     - ``d_k`` and ``g_k`` per layer to ``sq_cvt``, in row order.
   * - ``o_fpu_req_valid``, ``o_fpu_req``, ``i_fpu_req_ready``, ``i_fpu_rsp``
     - both
     - ``fpu_req_t``, ``fpu_rsp_t``
     - Client 1 of ``sq_fpu``.
   * - ``i_det_valid``, ``i_det``
     - in
     - ``det_drain_t``
     - Detection drain, taken in the cycle it is valid. Beats of another epoch are dropped.
   * - ``o_out_free``
     - out
     - 1
     - One pulse per detection pass whose outputs have all been handed to the DMA, and one per
       dropped beat that ends a pass (``pass_last``) outside a termination.
   * - ``o_wr_req_valid``, ``o_wr_req``, ``i_wr_req_ready``
     - out
     - ``wr_req_t``
     - Sample and record writes.
   * - ``o_wr_beat_valid``, ``o_wr_beat``, ``i_wr_beat_ready``
     - out
     - ``wr_beat_t``
     - Their beats, in request order.
   * - ``i_wr_ack``
     - in
     - ``wr_ack_t``
     - One WR_SAMPLES acknowledgement per group and one WR_RECORD acknowledgement per record.
       Only the error bit of ``resp`` of a WR_SAMPLES acknowledgement is used.
   * - ``o_out_backpressure``
     - out
     - 1
     - High for one cycle after each cycle in which a sample request or any beat waited on the
       DMA.
   * - ``o_job_end``, ``o_job_end_flags``
     - out
     - 1, 8
     - Pulse when the response of the last record has arrived, with the OR of all record flags.
   * - ``o_idle``
     - out
     - 1
     - The factor engine, the output path (both stages of ``sq_post_round`` included) and the
       write port are empty, and the record writer builds no record. Records still owed to later groups do not count, so the
       scheduler's flush can finish before the termination records are written.

Factor engine
-------------

Each row of the inverse gets one of four row contexts. A context is claimed by the row's first
element, so the read-out stalls while all four are busy. Every element goes through
``mag2`` (two ``sq_fp_mul`` and one ``sq_fp_add``) and then into an accumulating ``sq_fp_add``.
Element ``j`` adds into partial sum ``p[j mod 4]`` of its context, and the first four elements add
to +0. Element ``j`` reaches the adder at least four cycles after element ``j - 4``, and the
adder latency ``FP_ADD_LAT`` is three, so the partial sum it needs has already been written back
to the context and one element per cycle never waits. This is the interleaved accumulation of the
conjugate-gradient thesis (section The Accumulator), with the final reduction done as two more
additions per row. An elaboration check fails unless ``FP_ADD_LAT`` is below four, and the
engine has no forwarding path from the adder output.
The real part of element ``(k, k)`` is kept as ``Bkk``.

When the last element of a row has left the adder, the context runs a fixed program of 19
operations. Multiplications go to an own ``sq_fp_mul``, additions and subtractions to an own
``sq_fp_add`` (each with its operands registered after the selection), and the two reciprocals
to the shared operator port:

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 30

   * - Op
     - Result
     - Op
     - Result
   * - 0-2
     - ``s = (p0 + p1) + (p2 + p3)``
     - 10
     - ``h = sigma2 * t1``
   * - 3
     - ``a = lambda * Bkk``
     - 11
     - ``i = c * f``
   * - 4
     - ``c = lambda * lambda``
     - 12
     - ``den = h + i``
   * - 5
     - ``e = Bkk * Bkk``
     - 13
     - ``d = recip(mu)``
   * - 6
     - ``mu = 1 - a``
     - 14
     - ``mu2 = mu * mu``
   * - 7
     - ``b = lambda * s``
     - 15
     - ``rd = recip(den)``
   * - 8
     - ``t1 = Bkk - b``
     - 16
     - ``q = mu2 * rd``
   * - 9
     - ``f = s - e``
     - 17, 18
     - ``v = (d * d) * t1``

Every cycle the engine issues, for each of the three, the lowest ready operation of the oldest
context whose operands have returned. A port request is held in a request register until the port
takes it. Its tag is the context and the operation index, so responses may return in any order. When all 19 results of the oldest
context are in, the floors, saturation and exponent are applied in one cycle: a layer with
``mu <= MMSE_FLOOR`` or a NaN ``mu`` gets ``d = 0``, ``sinr = 0``, ``g = 0`` and a floor flag, a
layer with ``den <= 0``, NaN ``den``, ``q > SINR_MAX`` or NaN ``q`` gets ``SINR_MAX`` and a
saturation flag, and a singular group gets ``d = 0``, ``sinr = 0`` and ``g = 0`` with no layer
flags. ``d`` and ``recip(den)`` are computed for every row, and the selection discards what the
rules exclude. The output shift is ``r_k = 18 + g_k``.

``sigma2`` is the flushed noise of the job for MMSE and ZF alike, and ``lambda`` is taken from the
read-out, so a retried group uses the loading that was really applied.

The engine counts its operator requests in flight. A context is freed only when all its results
are in, so at most its two reciprocals per context (eight) are counted, and the counter's width is
taken from that bound. The engine drops every response that returns while ``i_term`` is high. ``i_term`` falls when the job ends. Either the job still owes termination
records, which are written only after the scheduler's flush has seen ``o_idle`` (which needs the
count at zero), or every record was issued before the termination and the engine is already empty.
No response of a terminated group can therefore reach a later job, which
``responses_back_before_release`` checks in every test.

Group table
-----------

The table has 16 entries (``REC_TABLE_ENTRIES`` of ``sq_pkg``, never more than the write
acknowledgement ring of ``sq_dma``, sample DMA chapter, Writes), indexed by the group index modulo
16. An entry is claimed by the first element of a group's first read-out. The read-out of a group
stalls while its entry is still held by the group 16 earlier, which has then not yet had its
record issued.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - busy, done, acked
     - Entry claimed, all factors out, WR_SAMPLES acknowledgement with OKAY seen
   * - ``r_k``
     - Eight signed bytes, read by the output path and the record
   * - ``sinr_k``
     - ``sq_ram_1r1w`` of 128 words (entry, layer), read by the record sequencer
   * - lambda, flags, floor mask
     - Loading, record flags (RETRIED, SINGULAR and REF_FLOOR from the read-out, LAYER_FLOOR and
       SINR_SAT from the layers) and one floor bit per layer. The record sequencer sets
       RETRY_DENIED on a SINGULAR group without RETRIED and REF_FLOOR, which only a group denied
       its retry can be.

Output path
-----------

A drain beat is registered together with the output shifts of its group. ``sq_post_round`` then
rounds the 32 parts (two elements, eight layers, real and imaginary) in two stages. The first
adds ``2^(r-1)`` for ``0 < r < 48``. The second shifts right by ``r``, gives 0 for ``r >= 48``,
shifts left for ``r < 0`` (any nonzero value saturates for ``r <= -16``) and saturates to 16 bits.
Layers ``l >= L`` give 0.

``sq_post_pack`` places the elements without a divide. For the next group it works out, in a
four-stage pipeline started as soon as the previous group begins, the first resource block
``first + g * G``, the blocks ``G_g`` in the group, the run length ``12 * G_g`` and the run base
``out + 48 * Lp * rb_first``. Within a group a subcarrier counter and a symbol counter advance by
the elements of each beat, and the run base advances by ``lay_sym_stride`` at each symbol. The two
elements of a beat are contiguous and never cross a 64-byte line, because every run starts at a
multiple of ``8 * Lp`` bytes and the element index of a beat is even.

The packed bytes are shifted to their offset in the line and merged into an open beat. The beat is
closed when the line is full, at the end of a symbol run and at the end of a pass. Closing at every
pass end keeps the output credits exact. Neighbouring groups never share a beat; where their bytes
meet in one line each writes its own strobes. Closed beats form bursts of contiguous lines, closed
at 16 beats, before a line that starts a new 4 KB page, at the end of a run and at the end of a
pass. The burst carrying the last element of a group has ``group_last`` set.

Closed beats go into a 128-entry beat queue and closed bursts into a 64-entry request queue. A
detection pass has at most 16 drain beats and each closes at most one beat, so the four output
credits of the uplink use at most 64 entries. A pass whose last drain beat carries no element and finds no open beat
leaves a marker in the beat queue. The marker is never written and only returns the pass's
credit once every earlier beat has gone. Record beats do not come from the beat queue, so a marker
can leave it while a record is being sent, but never between two beats of a sample burst.

The last pass of a job can still drain after the next job has started (scheduler chapter, Job
switch and end). Its beats then carry another epoch or direction and are dropped. The beat that
ends such a pass returns the pass's output credit one cycle later, past the beat queue, unless the
job is being terminated. When a credit of the beat queue leaves in that cycle, the dropped pass's
credit follows one cycle later, so ``o_out_free`` never carries two credits at once.

The bytes of a closed beat always form one range, because only consecutive pieces of one run merge
into a beat. A beat entry therefore keeps the first and the last byte of the range instead of 64
strobes, and the strobes are rebuilt at the queue output.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Queue entry
     - Bits
     - Fields
   * - Beat
     - 526
     - Data (512), first and last byte (6 each), pass end, marker
   * - Request
     - 64
     - Line address (58), ``len`` (4), ``group_last``, one pad bit

A request entry carries no group. Bursts leave in group order and the last burst of every group
has ``group_last`` set, so a counter at the queue output, cleared at the job start, supplies the
group. The unit testbench checks the group at the write port: every byte of a sample burst
belongs to the group the burst is written under or, in the downlink only, to the next group. The
pad bit brings the queue to 4,096 bits, the smallest array that the RAM wrapper maps to a macro.

A pass closes at most eight bursts: its 32 elements touch at most four runs (a run has at least 12
elements), and the part of a run inside one pass (at most 1,024 bytes) crosses at most one 4 KB
page. A precoding command of the downlink covers at most 32 elements of one plane and closes at
most eight bursts for the same reasons. Only passes that hold an output credit have bursts in the
queue, so the four uplink credits need 32 request entries and the eight downlink credits 64. The
queue keeps 64, which an elaboration check requires of ``REQ_DEPTH``.

Record sequencer and write port
-------------------------------

The write port holds one request register and a four-entry queue of accepted requests, and sends
beats strictly in the order of accepted requests. The queue pointers wrap at a power of two, which
an elaboration check requires of the queue depth (``ACC_DEPTH``). A record has priority over sample bursts when
both are ready.

The sequencer holds the next group whose record has not been issued. It starts a DONE record when
that group's entry is busy, done and acknowledged, reads the group's SINR values in eight cycles,
builds the two beats and waits for the request register. The group counts as issued in the cycle
its request enters the register, and the register then holds until the DMA takes it. A record is
never built twice. The record request is WR_RECORD at ``rec + 128 * g`` with ``len`` 1 and
``group_last`` set. A record that crosses a 4 KB page is still one request, and the DMA splits it
into two bursts with a single acknowledgement.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bytes
     - DONE record
   * - 0x00-0x03
     - Group index, status 1, flags
   * - 0x04-0x0f
     - lambda, job tag, floor mask
   * - 0x10-0x17
     - ``r_k`` for ``k < L``, otherwise 0
   * - 0x40-0x5f
     - ``sinr_k`` for ``k < L``, otherwise 0

Every other byte is 0. A termination record holds the group index, ``i_term_status`` and the tag.

A WR_SAMPLES acknowledgement with SLVERR or DECERR leaves the group's entry unacknowledged, so the
group never gets a DONE record. The error terminates the job, and the group's record is written
after the flush with ``i_term_status`` (interface chapter, Job completion).

When ``i_term`` rises, a DONE record that has not reached the request register is dropped, the
output path empties, and sample bursts not yet requested are discarded. Bursts already requested
still send every beat, after which the beat queue is cleared. After ``i_flush_done`` the sequencer
writes a termination record for every group from the next group to the last, one per group and in
order. Record acknowledgements are counted for the whole job, whatever their response, and the
response of the last one ends the job.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``records_in_order_formal``
     - One expression over a count of issued records: every record request taken is for the
       group equal to that count and below the group count, so each group gets one record, in
       order, and none is repeated.
   * - ``records_in_order``, ``record_acks_bounded``
     - The same as a concurrent property, and no more record responses than records.
   * - ``req_stable``, ``beat_stable``, ``fac_stable``, ``fpu_stable``
     - A valid output that is not taken keeps its value.
   * - ``output_in_region``
     - Every sample burst starts inside the job's output region.
   * - ``burst_contiguous``, ``open_beat_same_line``, ``beat_queue_space``
     - Bursts are contiguous, a piece merges only into its own line right after the bytes already
       there, and the output buffer never overruns.
   * - ``burst_length``, ``request_queue_bound``
     - A burst entering the request queue has 1 to 16 beats, and no more than eight bursts per
       output credit of the job's direction are queued (32 in the uplink, 64 in the downlink).
   * - ``phantom_between_bursts``
     - A pass marker leaves the beat queue only while no sample burst is partly sent.
   * - ``table_entry_free``, ``det_group_known``, ``ack_for_busy_group``
     - A table entry is never reused before its record, and drain beats and acknowledgements
       refer to groups present in the table.
   * - ``no_done_after_write_error``
     - No DONE record is issued for a group with a WR_SAMPLES acknowledgement carrying SLVERR or
       DECERR.
   * - ``response_once``, ``response_expected``
     - Every operator response answers one outstanding request.
   * - ``partial_written_back``, ``accumulate_in_step``
     - No element of a row reaches the accumulating adder while its partial sum is still in the
       adder, and the tracker of the factor engine's pipeline runs in step with that adder.
   * - ``outstanding_bounded``
     - No more than the port operations of the four contexts are in flight.
   * - ``responses_back_before_release``
     - ``i_term`` never falls while an operator request is outstanding.
   * - ``stale_credit_kept``
     - No credit of a dropped pass end is lost while an earlier one waits.
   * - ``idle_round_empty``
     - ``o_idle`` is low while a drain beat is in either stage of ``sq_post_round``, counted from
       the beats entering and leaving it.
   * - ``read_reset``, ``context_state_reset``, ``plane_position_reset``
     - In the first cycle after a reset, the SINR read count and capture flag of the record
       sequencer, the issued and ready bits and the row context of the factor engine, and the
       per-plane position of the packer hold their reset values.

Verification
------------

The unit testbench ``dv/post/tb_post.sv`` runs ``sq_post`` with the real ``sq_fpu``, whose other
client issues random requests, and a write port model with random backpressure and random
acknowledgement delays. For every group a channel
is drawn in C (``dv/post/tb_post_model.c``) and passed to the reference model, which gives the
record image, the output shifts and the SINR values. The testbench also inverts the loaded Gram
with the model's Gauss-Jordan routine, feeds that inverse as the read-out, and checks every
factor, every output byte (padding layers included, no byte written twice or outside the layout),
the group of every sample burst and every record word. Jobs cover layer counts 1, 2, 3, 4, 5 and 8, MMSE and ZF, group sizes 1, 2
and 4 with partial last groups, 1 to 14 symbols, all-zero, duplicated-column and weak channels,
empty drain beats (some of them ending a pass), a dropped beat of another epoch that ends a pass
at the end of every job, whose credit must return, error responses to records, four terminations
(one before any record, three at random points) with both termination statuses, two resets in
the middle of a job and a one-cycle reset while a record reads its SINR values, each followed by a
clean job. In a terminated job no termination record may be requested before ``i_flush_done``,
which the testbench holds back until the unit is idle. Single empty drain beats, each with idle
cycles before and after it, are sent to an idle unit, so that ``idle_round_empty`` sees a beat in
the first rounding stage alone.

Five more jobs drive the drain as the array shapes it: 16 beats per pass in quadrants of eight
elements, the rest of a group from the first quadrant and, in some passes, the first elements of
the next group in the quadrants left over. Most of their passes end with empty beats and leave a
marker. They include N = 8 with L = 1, where the output run of a symbol is 48 bytes and group
boundaries fall inside a line, groups of 12 elements, all-zero channel groups and a termination.
The testbench requires at least one marker to leave the beat queue while a record is being sent.
Run it with ``dv/post/run.sh``.

Known limitations
-----------------

The inversion engine sends the first and the second read-out of a group on one port, one after the
other, so the factor latency adds to the time that port is busy. In the unit testbench (suite
``post`` of ``make test``), with the next group held back in the same way and the other client of
the operator port active, the last factor of an 8 x 8 group leaves 185 cycles after its first
read-out element, and a group passes every 244 cycles (360 are budgeted). Four row contexts are the
limit: the read-out stalls while all four rows wait for their programs. With read-outs back to back
the engine finishes one 8 x 8 group every 158 cycles. The table keeps eight layers per uplink
group, which is the uplink maximum.

Downlink
--------

In a downlink job ``sq_post`` computes the column scales from the norm drain, packs the precoded
antenna samples ``z`` and writes one record per group. The uplink factor program and the SINR are
not used, and the operator port, the factor output and the table serve the downlink path.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_dmax_valid``, ``i_dmax``
     - in
     - ``dl_dmax_t``
     - ``dmax`` of each Gram matrix from ``sq_cvt``, kept per matrix slot.
   * - ``i_shift_valid``, ``i_shift``
     - in
     - ``dl_shift_t``
     - Filter shift ``sh_j`` of each row of a write load from ``sq_cvt``, for the record.
   * - ``i_norm_valid``, ``i_norm``
     - in
     - ``norm_beat_t``
     - Norm drain from the array, taken in the cycle it is valid. Beats of another epoch are
       dropped.
   * - ``i_pre_valid``, ``i_pre``
     - in
     - ``pre_drain_t``
     - Precoding drain from the array, taken in the cycle it is valid. Beats of another epoch are
       dropped.

None of the four has a ready. In a downlink job ``i_rd`` carries the first read-out, which the
engine sends to ``sq_post`` and ``sq_cvt`` together, and ``o_fac`` carries ``c_j``.

Read-out and group table
~~~~~~~~~~~~~~~~~~~~~~~~

``sq_post`` claims the group's table entry with the first element of the first read-out, takes
``lambda``, the flags RETRIED, SINGULAR and REF_FLOOR and the matrix slot, and discards the values.
A downlink entry holds 16 layers, so the table has eight downlink entries (group index modulo 8)
in the storage of the sixteen uplink entries, and a read-out stalls while its entry is held by the
group eight earlier. Because the norm pass of a group runs only after its first read-out, every
norm beat finds its entry claimed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Downlink content
   * - busy, done, acked
     - Bit ``e`` of the uplink vectors for entry ``e``. Done is set by the last ``c_j``.
   * - ``c_j``
     - The RAM of ``sinr_k``, word ``16 * e + j``
   * - ``sh_j``
     - The shift bytes of uplink entry ``2e + j[3]``, byte ``j[2:0]``, from ``dl_shift_t``
   * - lambda, flags, floor mask
     - As uplink. LAYER_FLOOR and the mask bits come from the column scale.
   * - matrix slot
     - Three bits per entry, selecting one of eight ``dmax`` registers kept per matrix slot

Column scale
~~~~~~~~~~~~

``sq_post_scale`` works on one group at a time, which the order of the chain guarantees: the norm
pass of group ``g + 1`` needs its norm load, which follows the write load of group ``g``, which
waits for every ``c_j`` of group ``g``.

A norm beat (``norm_beat_t``) arrives in every cycle of a norm drain, plane by plane and within a
plane layer by layer. The energy goes through a 37-bit ``sq_cvt_fix2f`` with no fraction bits, and
``2 * exp`` is added to the exponent of a nonzero result, which gives ``t = fix2f(energy, -2 *
exp)`` exactly. A plane-0 term is written straight into the layer's sum, because an addition to
+0 leaves a non-negative term unchanged. Terms of later planes enter a 64-entry queue (four planes
of 16 layers) and are added in queue order on the shared operator port. The head term waits while
the add of the same layer's previous plane is in flight, so each sum is formed in plane order even
when L is small and the beats of one layer arrive one cycle apart.

When the last beat has been summed the engine issues ``rsqrt(en_j)`` for every layer in order and,
as each result returns, ``fmul(r_j, pow2(30 + coef_exp))``. The operator tag holds the operation
and the layer. The floor ``en_j <= fmul(dmax, 2^42)`` is compared when ``rsqrt`` is issued, with
the product formed by an exponent add that equals ``fmul`` for every input. The result is then sent
to ``sq_cvt`` as ``factor_t`` (``scale = c_j``, ``filter_exp = 0``) in row order and written into
the table:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Condition
     - ``c_j``
     - Flags
   * - Singular group
     - 0
     - None
   * - ``en_j <= fmul(dmax, 2^42)``
     - 0
     - LAYER_FLOOR, mask bit ``j``
   * - Product zero or infinite
     - 0
     - LAYER_FLOOR, mask bit ``j``
   * - Otherwise
     - the product
     - None

The beats carry ``e0c_j`` in ``coef_exp`` (equal for every plane of a layer). At most one
operator request per layer is in flight, and responses are dropped during a termination as in
the factor engine.

Output path
~~~~~~~~~~~

Each precoding beat (``pre_drain_t``) is rounded by 15 bits with saturation in ``sq_post_round``,
whose 16 word lanes take the 16 values of the beat, and fills one whole 64-byte line. The beat
encodes its elements as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - N
     - ``elem``, ``elem_valid``
     - ``values``
   * - 16 to 64
     - Element ``elem`` of ``group``, valid when ``elem_valid[0]``, with ``elem_valid[1]`` at 0
     - Antennas 0 to 15 of plane ``plane``
   * - 8
     - Elements ``elem`` (even) and ``elem + 1``, valid by ``elem_valid[0]`` and ``[1]``
     - ``values[0..7]`` for ``elem``, ``values[8..15]`` for ``elem + 1``

At ``N >= 16`` the line of pass element ``e`` (symbol ``s``, subcarrier ``k``) in plane ``p`` is at
``out + s * ant_sym_stride + p * ant_plane_stride + 64 * k``. At ``N = 8`` the two elements of a
beat share a line. The placement reuses the uplink packer with an element of ``A`` antennas instead
of ``Lp`` layers and ``ant_sym_stride`` as the symbol stride. Because every plane of a window
replays the same elements, the packer keeps its subcarrier, symbol and run counters per plane. The
run parameters of a new group are taken from the parameter pipeline by plane 0 and kept for the
other planes of the same window, and the plane offset is added when a group starts.

Lines of one plane, one symbol and one group are contiguous and form bursts, closed at 16 beats,
before a 4 KB page, at the end of a symbol run and at the end of a command. Every strobe is set.
A beat whose elements are not valid writes nothing, and a command that writes nothing leaves a
marker as in the uplink. One output credit covers one precoding command (at most 16 lines), so the
128-entry beat queue holds the eight credits of the downlink (``DL_OUT_CREDITS``).

``group_last`` is set on the burst that carries the last element of a group in the last plane, so
each group has exactly one. The group that the request queue output assigns to a burst counts
these flags, so the first bursts of group ``g + 1`` in a window that straddles two groups are
written under group ``g`` when they precede the last plane of group ``g``. The DMA then
acknowledges them with group ``g``, which is earlier than their own record needs, so a record in
memory still implies that its group's samples are in memory.

Record
~~~~~~

A downlink DONE record holds the group index, status 1, the flags, ``lambda``, the tag and the
floor mask as in the uplink, ``sh_j`` at byte ``0x10 + j`` and ``c_j`` at byte ``0x40 + 4j`` for
``j < L``, and zeros elsewhere. The sequencer reads the 16 words of the entry in 16 cycles (eight
in the uplink) and issues the record once the group's sample writes are acknowledged, exactly as
in the uplink. Termination records are unchanged.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``dl_entry_free``
     - A downlink read-out never claims an entry whose record has not been issued.
   * - ``norm_group_known``, ``pre_group_known``, ``shift_group_known``
     - Norm beats and filter shifts belong to a claimed group, and precoding beats to a group
       whose column scale is done.
   * - ``beats_one_group``, ``beats_in_order``
     - Norm beats of one group only, inside the job's planes and layers, ``last`` on the last one.
   * - ``dmax_slot_steady``
     - ``dmax`` of the slot being scaled is not replaced.
   * - ``fac_stable``, ``fpu_stable``, ``response_expected``, ``responses_back_before_release``
       (``sq_post_scale``)
     - As in the factor engine.
   * - ``outstanding_bounded``
     - No more than one operator request per layer is in flight.

Verification
~~~~~~~~~~~~

The unit testbench runs fifteen downlink jobs after the uplink jobs, with groups built by the same
helper as the conversion testbench, which checks every group against ``sq_model_dl_filter``. For
each group it sends ``dmax``, the read-out, the norm beats (planes back to back or up to two
cycles apart), the filter shifts after the group's ``c_j`` and the precoding drain in windows that
straddle two groups as the array does. Expected values come from the model: ``c_j`` and the record
image (``sq_model_dl_record``), and ``z`` from ``sq_model_dl_precode``. The exact sums that the
drain carries are formed from the model's ``Wq`` and checked to round to the model's ``z``. Every
written byte of ``z`` and every record word is compared, no byte may be written twice or outside
the expected samples, and every output credit must return. The downlink jobs use the job setup,
the read-out driver, the factor sink (which takes the column scales), the write port model, the
window planning of the drain and the termination sequence of the uplink jobs, and differ from
them only in their drains and expected outputs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Jobs
     - Content
   * - Shapes
     - L = 1, 2, 4, 8, 9 and 16 at N = 8, 16, 32 and 64, ZF and RZF, G = 1, 2 and 4, one to three
       symbols, up to 41 groups (more than the eight entries), random backpressure up to 50%
   * - Groups
     - Random, all-zero, two identical users and a last layer 72 dB down, which covers singular
       groups and columns floored by ``2^42 * dmax``
   * - Floor edges
     - Two jobs move one column of every group onto ``fmul(dmax, 2^42)``, one unit in the last
       place above it, or to three quarters of it. The helper works out ``c_j``, the flags, the
       mask and ``sh_j`` again by the numerics rules, and each case must occur.
   * - Infinite and NaN parts
     - Two jobs (L = 4 and 16) in which every second group has a weak channel and an inverse
       with +inf in ``B[0][0].re``, a NaN in ``B[1][0].re`` and -inf in ``B[2][0].im``, so that
       ``coef_exp`` carries -128. At least one such group must keep a nonzero ``c_0``.
   * - Termination
     - Two jobs terminated at a random point, with one record per group in order and the
       termination records only after the flush
