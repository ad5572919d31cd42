Array
=====

``sq_array`` is the shared compute core. It has D x D complex multiply-accumulate cells in four
quadrants of D/2 x D/2, and it runs the uplink Gram, filter formation and detection passes that
the scheduler sends it, one command at a time and in order. Every quadrant takes its own row and
column operand vector in every cycle. A cell forms a complex product with three real multipliers
and accumulates it exactly in 48-bit I and Q accumulators. At the end of a pass the accumulators
are copied into shadow registers, and the drain reads the shadows while the next pass accumulates.
The drain sends Gram rows to ``sq_cvt``, filter words to the filter store in ``sq_hbuf`` and
detection results to ``sq_post``.

The product uses D = 16 and the layout build D = 4. Both builds run every uplink shape with the
same results bit for bit. When a job has more layers than a quadrant has rows (L > D/2, which only
happens at D = 4), a pass is folded: it runs several times over the same operands, each run (a
fold) computing one tile of the output with its own shadow copy and drain. The downlink phases
are folded in the same way at D = 4 (section Downlink).

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``sq_array``
     - Pipeline taps, buffer read ports, completion and idle.
   * - ``sq_array_seq``
     - Command register, pass sequencer, drain and filter-store gates, staging bank selection.
   * - ``sq_array_stage``
     - Operand staging: its sub-units below, the bank selection of the filter lanes and the
       counter of the channel ring.
   * - ``sq_array_stage_sample``
     - Sample transpose of one port (the even or odd elements), with the element word of a
       landing pair and the operand lane read.
   * - ``sq_array_stage_filter``
     - One bank of one port half of the filter transpose, with its lane read. The port 1 halves
       form the downlink channel ring.
   * - ``sq_array_stage_gram``
     - Rows 0 to 3 or 4 to 7 of the Gram transpose in both banks, with the bank and lane read.
   * - ``sq_array_stage_build``
     - Operand build for the quadrants, from the staged lanes, the coefficient column, the
       precoding filter words and the filter channel delay.
   * - ``sq_array_quad``
     - One quadrant: operand registers, row and column pre-adds, and its cells.
   * - ``sq_array_cell``
     - Three products, combine, accumulate and shadow.
   * - ``sq_array_drain``
     - Shadow read-out, quadrant sums for the Gram, filter rounding, detection beats.
   * - ``sq_array_coef``
     - Coefficient store with two slots, or one slot of up to 16 layers: handshake, slot state,
       row shifts and the selection between its banks.
   * - ``sq_array_coef_bank``
     - One bank of 8 x 8 coefficients, with its write port and the read of Q rows of a column.
   * - ``sq_array_delay``
     - Shift register for the tap lines and the filter channel delay.
   * - ``sq_array_pkg``
     - Tap positions and the internal slot words. It must be compiled after ``sq_pkg`` and
       before the other ``sq_array`` files.

The operand staging and the coefficient store are built from sub-units that can each be laid
out on their own (implementation chapter, Layout). A sub-unit holds its registers with their
write logic and reads them at the operand lane of the cycle, and the parent keeps the wiring,
the selection between banks and the slot and ring control.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Instance
     - Copies
     - Content
   * - ``u_stage.g_sample[p].u_sample``
     - 2
     - Elements ``2i + p`` in entry ``i``, D entries per bank. Port 1 also takes the high lanes
       of port 0 for an odd element of an eight-antenna plane.
   * - ``u_stage.g_filter_port[p].g_bank[b].u_filter``
     - 4
     - Eight filter words of port ``p`` in bank ``b``. The port 0 instances also take Gram
       layers 8 to 15, and the port 1 instances shift as one 16-word ring, bank 0 first.
   * - ``u_stage.g_gram[h].u_gram``
     - 2
     - Gram rows ``4h`` to ``4h + 3`` in both banks.
   * - ``u_stage.u_flt_delay``
     - 1
     - Four channel words (``FLT_DELAY``), no reset.
   * - ``u_stage.u_build``
     - 1
     - Row and column operands of the four quadrants.
   * - ``u_coef.g_bank[b].u_bank``
     - 4
     - Coefficient bank ``b``. It returns Q rows of a column from a start row, wrapping after row 7,
       and the parent selects a bank per row. At D = 16 banks 2 and 3 read from row 0 for the
       high half of a wide column.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 16 46

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_job``
     - in
     - ``job_t``
     - Antennas, planes and layers of the running job.
   * - ``i_term``
     - in
     - 1
     - Termination. Empties the coefficient store and holds ``o_coef_ready`` high.
   * - ``i_cmd_valid``, ``i_cmd``, ``o_cmd_ready``
     - in, in, out
     - ``array_cmd_t``
     - Commands. Ready is high while the one-entry command register is empty.
   * - ``o_pass_done``
     - out
     - ``pass_done_t``
     - Command completion and the owner of the issue slot (below).
   * - ``o_ch_rd_*``, ``i_ch_rd_data``
     - out, in
     - 512-bit word
     - Channel slot read, data ``HBUF_RD_LAT`` cycles after the request.
   * - ``o_smp_rd_*``, ``i_smp_rd_data``
     - out, in
     - 2 x 512-bit word
     - Sample buffer reads, two ports.
   * - ``o_flt_wr_*``
     - out
     - 512-bit word
     - Filter store write, one word per cycle.
   * - ``o_flt_rd_*``, ``i_flt_rd_data``
     - out, in
     - 2 x 512-bit word
     - Filter store reads. Port 0 serves the pass's own group, port 1 the next group.
   * - ``i_coef_valid``, ``i_coef``, ``o_coef_ready``
     - in, in, out
     - ``coef_t``
     - Filter coefficients B'q and row shifts, one element per beat.
   * - ``o_gram_valid``, ``o_gram``
     - out
     - ``gram_row_t``
     - Gram drain, one row per cycle. The consumer always accepts.
   * - ``o_det_valid``, ``o_det``
     - out
     - ``det_drain_t``
     - Detection drain, two elements per cycle. The consumer always accepts.
   * - ``o_idle``
     - out
     - 1
     - No command held, no slot in the pipeline and the drain empty.

Commands
--------

A command is one Gram pass, one filter formation for a whole group (one pass per plane) or one
detection pass. The fields of ``array_cmd_t`` are used as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Use
   * - ``phase``
     - ``PH_GRAM``, ``PH_FILTER``, ``PH_DETECT`` or a downlink phase (section Downlink). Other
       values fire an assertion.
   * - ``epoch``, ``retry``, ``mat_slot``
     - Copied to the Gram rows (epoch also to the detection beats).
   * - ``group``
     - Group of the pass. It selects the filter slot and the coefficient slot (``group[0]``).
   * - ``ch_slot``
     - Channel slot of a Gram or filter command.
   * - ``elem_first``
     - Detection: element of ``group`` in the first column of quadrant 0.
   * - ``elem_count``
     - Detection: elements of ``group`` in the pass, from quadrant 0 on. At least 1.
   * - ``group_next``, ``elem_count_next``
     - Detection: elements 0 to ``elem_count_next - 1`` of the next group, starting at the first
       quadrant after those of ``group``. Zero when the pass does not straddle.
   * - ``smp_base``
     - Detection: sample ring word of element ``elem_first``, plane 0.
   * - ``smp_base_next``
     - Detection: sample ring word of element 0, plane 0, of ``group_next``.

The two counts together must not exceed 2D (32 in the product, 8 at D = 4).

The sequencer takes the shape of the job (N, P, L and the fold counts, layer shift and
write-pass plane length that follow from them) from ``i_job`` when it accepts a command, and the
command keeps that shape in the command registers until its last issue slot. ``i_job`` must not
change while a command is offered or held, because the job queue starts a job only when the
scheduler, and with it the array, is idle. The assertion ``job_held_while_busy`` checks this.

``o_pass_done.valid`` is high for one cycle per command, when the last issue slot of the command
reaches the operand tap. By then every buffer read of the command has returned, so its channel
slot, its sample words and (for the last pass of a group) its filter slot may be reused. The drain
of the command may still be running. ``o_pass_done.owner`` is the phase of the issue slot in every
cycle: the phase of the command being issued, or of the command waiting on a gate, and
``PH_IDLE`` otherwise. It is one cycle late and feeds the per-phase counters through the
scheduler.

Pipeline
--------

The sequencer emits one issue slot per cycle into a line of registers. Buffer reads and operand
builds take the slot word at fixed taps, so every command sees the same latency. With
``HBUF_RD_LAT`` = 2 the taps are:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Tap
     - Action
   * - 0
     - Sample and filter store reads of detection.
   * - 12
     - Channel reads of the Gram and the filter.
   * - 18
     - Operand build into the quadrant operand registers.
   * - 19
     - Row and column pre-adds.
   * - 20
     - Products (17 x 16 bits).
   * - 21
     - Combine and accumulate. The last slot of a pass copies into the shadows.
   * - 22
     - First shadow read of the drain. Gram rows leave two cycles later, filter words three and
       detection beats one.

Detection reads run one plane (16 slots) ahead of the operands, because a plane needs 32 sample
words and 2L filter words before its first antenna can be used. The Gram reads run four slots
ahead, because an antenna's layer vector is complete only after the last word of its plane.
Filter channel words wait four cycles in a delay line so that the Gram and the filter share one
channel read tap. Every channel read carries the layer of its word within the plane as its index
(the slot's step in the plane), and only the Gram transposes use it, as the row of the word. The
filter paths take their words by position in a delay line.

Passes
------

Let ``A`` be the antennas of a plane (16, or 8 at N = 8), ``P`` the plane count and ``Q = D / 2``
the rows of a quadrant. A pass of each phase runs ``F`` folds.

.. list-table::
   :header-rows: 1
   :widths: 12 22 24 18 10 14

   * - Phase
     - Folds ``F``
     - Issue slots per fold
     - Operand slots
     - Shadow copy
     - Drain beats per fold
   * - Gram
     - ``ceil(L / Q)`` if ``L > Q``, else 1
     - ``P * W``
     - the last ``R`` slots of each plane window of ``W`` slots
     - last slot
     - ``min(Q, L - f * Q)`` rows, L if not folded
   * - Filter
     - ``ceil(L / Q) * C`` per plane
     - L
     - every slot (layer ``l = slot``)
     - last slot
     - ``min(Q, L - r * Q)`` words
   * - Detection
     - 1, 2 or 4 for ``L <= Q``, ``L <= 2Q`` and above
     - ``16 * P``
     - ``16 * p + a`` for antennas ``a < A``
     - slot ``16 * (P - 1) + A - 1``
     - ``D / F``

A Gram plane window reduces ``R`` antennas, ``R = A`` on a folded pass and ``A / 4`` otherwise. It
is ``W = max(L, 4, R + max(w - 4, 0))`` slots long, where ``w`` is the number of channel words of
a plane (L, or ``ceil(L / 2)`` at N = 8), so that the last word has landed before the first
reduction slot. A filter plane is split into ``C`` column halves when it is wider than the ``2D``
antennas of the four quadrants (``C = 2`` at D = 4 and N >= 16, else ``C = 1``). Fold ``f`` of a
Gram pass and row tile ``r`` of a filter plane cover output rows ``f * Q`` and ``r * Q`` on.

Two gates can hold the start of a fold (or of a filter plane) and so lengthen it:

* Drain gate. The shadow copy of a fold must not come before the last shadow read of the previous
  drain. A fold starts only when its copy slot is no earlier than the end of the previous drain.
  The assertion ``shadow_not_overwritten`` checks it at the drain.
* Filter-store gate. A detection pass reads a group's filter 16 slots ahead of its operands. Row
  ``k`` of the last plane of a filter command is presented to the filter store at tap ``25 + k``
  of the command's last issue slot and can be read from tap ``26 + k``, so the last row of a
  plane follows row 0 by ``L - 1`` cycles. Each filter slot has a counter that is loaded with
  ``ARRAY_FLT_TAIL`` (27) as that last slot issues and counts down to 0. It is 1 in the first
  cycle in which a read finds row 0 of the last plane. A detection pass starts only when the
  counters of the slots it reads are at most ``V = (P - 1) * min(F_filter * L, 16)``, so the gate
  holds a pass for at most ``max(0, 27 - V)`` cycles.

  The gate holds word by word. The pass reads word ``(P - 1, k)`` in its slot
  ``16 * (P - 1) + k``, at least three cycles after that word was presented for writing, and a
  word of an earlier plane is written at least as much earlier as it is read. A read must come
  at least one cycle after the write of its word, so detection has two cycles to spare.
  ``flt_read_after_write`` checks every filter read of the array against the words written since
  the filter command of its slot began.

A detection pass runs only the folds that hold elements. With ``S`` element slots of ``Q``
elements in use (those of ``group`` and of ``group_next``, at most 4), it runs folds 0 to
``F' - 1`` with ``F' = ceil(S * F / 4)`` and ends after fold ``F' - 1``, whose last drain beat
carries ``pass_last``. At D = 16 every uplink pass has ``F = F' = 1``. At D = 4 a short last pass
of a group is shorter, for example two of four folds for the last four elements of a group of 12
at L > 4.

The folds of one command never wait for each other, so only the first fold of a command can wait
on the drain of the command before it. After its last issue slot a command leaves at most
``B = max(min(L, Q) - 1, D / F_detect - 17 + A)`` drain beats for the next one to wait on.

The array cycles of one group of ``E`` resource elements are then:

.. list-table::
   :header-rows: 1
   :widths: 16 38 46

   * - Pass
     - Without a gate
     - Upper bound
   * - Gram
     - ``F * P * W``
     - ``F * P * W + max(0, B + 1 - P * W)``
   * - Filter
     - ``F * P * L``
     - ``F * P * L + max(0, B + 1 - L)``
   * - Detection
     - ``F' * 16 * P`` per pass
     - ``ceil(E / 2D) * F * 16 * P + 2 * max(0, 27 - V)``

A pass counts for the group in its command. A detection pass that straddles two groups counts for
the first, and it still takes ``min(2D, rest)`` elements of that group, so a group has at most
``ceil(E / 2D)`` passes of its own. At most two of them wait on the filter-store gate: the first,
for the group's own filter, and the last, for the filter of the next group it straddles into.
Admission charges exactly the upper bound (interface chapter, Admission). A pass with
``F' < F`` takes fewer cycles than the bound counts for it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Group of N = 64, L = 8, G = 1, S = 12
     - Gram
     - Filter
     - Detection
   * - D = 16, without a gate
     - 32
     - 32
     - 5 x 64
   * - D = 16, upper bound
     - 32
     - 40
     - 326
   * - D = 4, without a gate
     - 320
     - 256
     - 18 x 256
   * - D = 4, upper bound
     - 320
     - 256
     - 4,608

Mapping
-------

Gram. Quadrant ``q`` accumulates antennas ``q * A / 4`` to ``q * A / 4 + A / 4 - 1`` of every
plane, one antenna per cycle. Its row and column operands are the same layer vector of that
antenna, and the row is conjugated, so cell ``(i, j)`` forms ``conj(h[a][i]) * h[a][j]``. The
channel words of a plane land in one bank of the Gram transpose (bank per plane window,
alternating also across folds), so a plane can be read while the previous one is reduced. The
drain sums the four quadrants. On a folded pass every quadrant reduces all antennas of the plane
instead: fold ``f`` puts layers ``f * Q + i`` on the rows, quadrant ``q`` puts layers ``q * Q + j``
on the columns, and the drain sends the quadrants side by side as one row.

Filter. Rows are layers ``k``, columns are the antennas of one plane, and the reduction runs over
layers ``l``. The row operand is column ``l`` of B'q (layers ``k >= L`` are zero). The column
operand is the channel word of layer ``l`` of the plane. Antenna ``a`` of column half ``c`` sits
in quadrant ``(a - 2D * c) / Q``, column ``a mod Q``, so at D = 16 only the upper two quadrants are
used. Row tile ``r`` takes rows ``r * Q`` to ``r * Q + Q - 1`` of B'q. The cell forms
``conj(conj(B'q) * h)``, which is B'q times ``conj(h)``, with the output conjugate folded into the
accumulate as a subtract.

Detection. Rows are layers and columns are eight elements per quadrant (D / 2 in general), so a
pass holds 2D elements in four element slots of Q elements. With ``F`` folds, fold ``f`` takes
element slots ``f * 4 / F`` to ``(f + 1) * 4 / F - 1``, and quadrant ``q`` takes layer tile
``q mod F`` of element slot ``f * 4 / F + q / F``. Slots before the first slot of ``group_next``
use filter port 0, the others port 1. The sample transpose holds 2D element words in each of two
banks. A word is written when it lands and read one antenna per cycle one plane later, and planes
alternate banks. Every fold reads the sample and filter words again.

At D = 16 the two banks share one array of 16 rows of 16 antennas per port, which is written in
place. Bank 0 puts element ``2k + s`` in row ``k`` of port ``s`` with its antennas along the row,
and bank 1 puts it in column ``k`` with antenna ``a`` in row ``a``. The pair that lands in slot
``k`` of a plane therefore overwrites exactly antenna ``k`` of every element of the other bank.
The operand tap reads that antenna in the same cycle, because it runs exactly one plane (16 slots) behind the
landing, or earlier when the sequencer has left a gap. Precoding keeps this order because
precoding commands start at least 16 cycles apart at D = 16 (section Downlink). At D = 4 a pair
lands faster than the operand tap frees the lanes, and a precoding command is read by several
folds, so D = 4 keeps two separate banks.

Buffer layouts
--------------

The array reads and writes the buffers of ``sq_hbuf`` in these layouts.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Buffer
     - Layout
   * - Channel slot
     - N >= 16: word ``p * L + l`` holds the 16 antennas of plane ``p``, layer ``l``, antenna
       ``a`` in lane ``a``. N = 8: word ``l / 2``, antenna ``a`` in lane ``8 * (l mod 2) + a``.
   * - Sample ring
     - The symbols of a group are contiguous. N >= 16: element ``e``, plane ``p`` at
       ``(base + e * P + p) mod 768``, antenna in the lane. N = 8: element ``e`` at
       ``(base + e / 2) mod 768``, antenna ``a`` in lane ``8 * (e mod 2) + a``.
   * - Filter store
     - Slot ``group[0]``, word ``p * L + k`` holds ``W[k][a]`` for the 16 antennas of plane
       ``p`` in lane ``a``. At N = 8 lanes 8 to 15 are written as 0.

Lane ``i`` of a word is bits ``32 * i + 31`` to ``32 * i``, with I in the lower 16 bits.

Drain and rounding
------------------

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Phase
     - Output
     - Rounding
   * - Gram
     - ``o_gram``, one row ``i`` per cycle, rows 0 to L-1, ``last`` on row L-1
     - None. ``values[j]`` is ``acc_ij`` for ``j < L`` and 0 above, exact in 48 bits (sum of
       the four quadrant partial sums, or one quadrant on a folded pass).
   * - Filter
     - ``o_flt_wr_*``, word ``p * L + k`` in the group's slot
     - Each part rounded half up by the row shift ``sh_k`` of the coefficient beat and saturated
       to 16 bits, as in the numerics chapter. A shift of 48 or more gives 0, a negative shift
       is a left shift (clamped at 17 places).
   * - Detection
     - ``o_det``, beat ``t`` carries pass elements ``2t`` and ``2t + 1``
     - None. ``values[k]`` is layer ``k`` of element ``elem`` and ``values[8 + k]`` of element
       ``elem + 1``, exact in 48 bits. Layers ``k >= L`` are 0.

A 96-bit value holds I in bits 47:0 and Q in bits 95:48, both two's complement. Every detection
pass drains ``D / F`` beats after each fold it runs, including beats whose elements are not valid,
so D beats (16 in the product) when it runs all its folds, and ``pass_last`` marks the last beat
of its last fold. At D = 4 and
N >= 16 the filter words of the first column half are held in the drain (512 bits) and written
together with the second half, because the filter store has no write mask. ``group`` and ``elem`` of a beat are those of the quadrant that
holds it. ``elem_valid`` is never 2'b10.

The first drain stage reads the shadows and does no arithmetic. In every beat it selects row
``beat mod Q`` of the four quadrants and two of their columns, and every path takes its values from
these three selections. Detection and precoding at N = 8 use the even column ``2 * beat mod Q``
and the odd column after it, precoding at N >= 16 uses column ``beat mod Q``. Arithmetic starts in
the second stage, so no path runs from a shadow through a select and an adder in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 30 38 16

   * - Path
     - First stage (shadow read)
     - Later stages
     - Output after the read
   * - Gram
     - Row of every quadrant
     - Sum of the four quadrants, or the quadrants side by side on a tiled or wide pass
     - 2 cycles
   * - Filter
     - Row lanes of the plane, or the column-half hold
     - Shift, then round and saturate
     - 3 cycles
   * - Norm
     - As the filter
     - Exponent, shift, round, squares, sum
     - 7 cycles
   * - Detection
     - Even and odd column of the element slot
     - None
     - 1 cycle
   * - Precoding
     - Column of the element, or the even and odd column at ``N = 8``
     - None
     - 1 cycle

The second Gram stage adds the four registered quadrant rows in two levels of 48-bit additions,
so the Gram needs no third stage. Every shadow read is in the first stage, and the drain gate, the
filter-store gates, ``ARRAY_FLT_TAIL`` and the admission cost count shadow reads and filter writes
only, so they do not depend on the later stages.

Coefficient store
-----------------

The store has two slots, selected by ``group[0]``, each with L x L 16-bit coefficients and L row
shifts. ``o_coef_ready`` is low while the addressed slot holds a complete group (``last`` seen)
whose filter command has not yet started the drain of the last fold of its last plane (the only
fold at D = 16). At that point every coefficient has been used and the row shifts have been taken
into the drain, also on a folded pass, whose later folds read the same columns again. The scheduler must
issue a filter command only after ``o_coef_done_valid`` from ``sq_cvt`` for that group.

Termination and idle
--------------------

The array finishes every command it has accepted, because the scheduler stops issuing. While
``i_term`` is high the coefficient store accepts and discards beats and its slots are empty.
``o_idle`` is high when the command register and the sequencer are empty, the last issued slot
has left the pipeline and the drain has finished.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``cmd_handshake_stable``
     - A command is held unchanged until accepted.
   * - ``job_held_while_busy``
     - The shape fields of ``i_job`` do not change while a command is offered, queued or issuing.
   * - ``det_fold_in_range``
     - A detection pass issues no fold beyond its last fold that holds elements, which is below
       its fold count.
   * - ``cmd_phase_known``, ``det_pass_fits``
     - Only known phases, and detection counts within the pass size.
   * - ``shape_supported``
     - L <= 2D and L <= 8 in the uplink.
   * - ``shadow_not_overwritten``
     - No shadow copy before the previous drain has read its last beat.
   * - ``coef_handshake_stable``, ``coef_no_overwrite``, ``coef_release_of_load``
     - Coefficient beats are held until accepted. A count per slot of complete loads (beats with
       ``last`` taken at the port) less releases is 0 whenever a beat is taken for that slot, and
       1 whenever the slot is released. ``i_term`` clears the count.
   * - ``smp_addr_in_range``, ``flt_word_in_range``, ``ch_word_in_range``
     - Buffer addresses stay inside their buffer or slot.
   * - ``flt_read_after_write``
     - Every filter store read of a command issued after the filter command of its slot finds its
       word written since that filter command began (at D = 4, after both column halves).
   * - ``ch_index_is_layer``
     - The index of a channel read is below L and, at N >= 16, is the layer of the word it reads
       in its plane.
   * - ``pass_done_known``
     - Completions carry a known phase.
   * - ``sample_lane_in_place``
     - At D = 16 every sample lane used by the operand build equals the lane of a two-bank copy
       of the transpose, which is kept in simulation only.
   * - ``ring_apart_from_filter``
     - No detection filter word lands in the port 1 half of the filter transpose while it shifts
       as the downlink channel delay line.

Verification
------------

``dv/array/tb_array.sv`` drives the array alone with behavioural buffers and an integer reference
(Gram, rounded filter, detection) for eight job shapes at D = 16 and eleven at D = 4. The shapes
cover every N, L of 1 to 5, 7 and 8 (every fold count at D = 4), partial last groups, straddling
passes, ring wrap, random coefficient stalls, extreme row shifts and a full-scale negative channel
coefficient. Where a shape never waits on a gate, the Gram and detection cycles must equal the
pass lengths above.

``dv/array/tb_core.sv`` runs the scheduler and the array against behavioural DMA, inversion and
output models, with the cost monitor described in the scheduler chapter. ``dv/array/tb_cost.sv``
compares the cost of ``sq_jobq_cost`` with the reference model for every uplink and downlink shape
and 300 random uplink ranges. ``make -C dv/array`` runs these three, ``tb_sched_rate`` (the
scheduler's command rate into a ready array) and the downlink bench of section Downlink at D = 16
and D = 4. ``make test`` runs the same benches as the suites ``array`` (D = 16) and ``array4``
(D = 4).

The operand staging and the coefficient store, each with its sub-units, are proved equivalent by
eqy with their former form as one module at D = 16 and at D = 4. The proof is not part of any make
target.

The benches of both directions share their setup and drivers through include files in
``dv/array``, so that each piece is written once.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - File
     - Content
     - Included by
   * - ``sq_tb_array_cmd.svh``
     - Clock, reset, job and the array command port
     - ``tb_array``, ``tb_array_dl``, ``tb_core``, ``tb_sched_dl``
   * - ``sq_tb_array_dut.svh``
     - ``sq_array`` with buffer models of the buffer unit's read latency, and the uplink layouts
       of the channel slots and the sample ring
     - ``tb_array``, ``tb_array_dl``, ``tb_core``
   * - ``sq_tb_array_shape.svh``
     - Shape setup with the channel blocks, the Gram row and filter word checks, the coefficient
       and command drivers, and the command order of the scheduler with windows straddling into
       the next group
     - ``tb_array``, ``tb_array_dl``
   * - ``sq_tb_sched_dut.svh``
     - ``sq_sched`` with its ports, the job shape and the job start
     - ``tb_core``, ``tb_sched_dl``

``sq_tb_array_shape.svh`` calls back into the bench that includes it for the coefficients,
references and ring contents of a group (``setup_group``), the ring words of a run of elements
(``elem_words``), one coefficient beat (``coef_beat``), the passes of one group (``send_group``)
and one window (``send_window``). The drain checks, the command gates and the cycle checks stay in
each bench.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Run
     - Result
   * - Array shapes, D = 16
     - 1,435 checks passed
   * - Array shapes, D = 4
     - 1,036 checks passed
   * - Scheduler and array, D = 16, seven jobs, an abort, a reset and eight random jobs
     - 7,623 checks passed, no group over its admitted array cycles
   * - Scheduler and array, D = 4, four jobs (up to N = 64, L = 8), two aborts, a reset and
       eight random jobs
     - 380 checks passed, no group over its admitted array cycles
   * - Admission cost against the reference model, D = 16 and D = 4
     - 564 descriptors equal at each size (396 uplink, 168 downlink)
   * - Reference job, N = 64, L = 8, 273 groups, G = 1, S = 12, one retry
     - 97,757 cycles to the last detection beat (target 110,592)

Limitations
-----------

* The staging is in flip-flops: about 50 Kbit at D = 16 (sample transpose 16 Kbit, filter
  transpose 16 Kbit, Gram transpose 8 Kbit, channel delay 2 Kbit, coefficients 8 Kbit) and about
  45 Kbit at D = 4, where the sample transpose holds 8 Kbit, the filter hold 0.5 Kbit and the
  downlink column-half hold 1.5 Kbit.
* At D = 16 the array is synthesized as its sub-units and one quad and timed within the whole
  design by ``make synth`` (implementation chapter). It is not placed at that size.

Downlink
--------

The downlink adds three phases to the command stream: ``PH_DL_GRAM``, ``PH_DL_FILTER`` and
``PH_PRECODE``. A filter command carries its pass kind (``DLF_NORM`` or ``DLF_WRITE``) and a
precoding command its plane, in the ``array_dl_cmd_t`` word on ``i_dl_cmd``, which is sampled
with ``i_cmd``. The cells, shadows and drain gate are shared with the uplink. The values of each
phase follow the numerics chapter (section Downlink signal chain). The sections before D = 4
describe the product array (D = 16).

.. list-table::
   :header-rows: 1
   :widths: 30 8 16 46

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_dl_cmd``
     - in
     - ``array_dl_cmd_t``
     - Pass kind and plane of the command on ``i_cmd``, held with it until accepted.
   * - ``o_norm_valid``, ``o_norm``
     - out
     - ``norm_beat_t``
     - Norm drain to ``sq_post``, one word (plane, layer) per cycle. No ready.
   * - ``o_pre_valid``, ``o_pre``
     - out
     - ``pre_drain_t``
     - Precoding drain to ``sq_post``, 16 beats per command. No ready.

Mapping
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - Phase
     - Cell (row, column) and quadrant
     - Row operand
     - Column operand
   * - DL Gram, ``L <= 8``
     - The uplink Gram pass, unchanged
     - As uplink
     - As uplink
   * - DL Gram, ``L > 8``
     - Layers ``(i, j)``, quadrant ``2 * (i / 8) + j / 8``, one antenna per cycle
     - ``conj(h[a][i])`` (``conj_row``)
     - ``h[a][j]``
   * - DL filter
     - Layer ``j``, antenna ``a`` of the plane, quadrant ``2 * (j / 8) + a / 8``, one layer
       ``l`` per cycle
     - Column ``l`` of the coefficient store, ``conj(Bq[j][l])`` (``conj_row``)
     - Channel word ``p * L + l`` (word ``l / 2`` at ``N = 8``)
   * - Precoding, ``N >= 16``
     - Antenna ``a`` of plane ``p``, pass element ``t < 16``, quadrant ``2 * (a / 8) + t / 8``,
       one layer ``j`` per cycle
     - Filter word ``p * L + j`` of the element's group
     - Layer ``j`` of the staged symbols
   * - Precoding, ``N = 8``
     - Antenna ``a < 8``, pass element ``t < 32``, quadrant ``t / 8``
     - Filter word ``j`` of the element's group
     - Layer ``j`` of the staged symbols

``conj_out`` is never set in the downlink, and precoding uses no conjugate at all. At ``N = 8``
the filter uses column half 0 only (quadrants 0 and 2). Precoding takes its elements in slots of
eight, as detection does. Element slots before ``quad_next`` belong to ``group`` and read filter
port 0, the others belong to ``group_next`` and read port 1. At ``N >= 16`` a window therefore
straddles two groups at column-half granularity (8 elements), at ``N = 8`` at quadrant
granularity.

Operand staging
~~~~~~~~~~~~~~~

For ``L > 8`` every channel read of the job is issued at the sequencer output (tap 0) instead of
tap 12, so that a plane is complete 16 cycles ahead of its operands. For ``L <= 8`` the downlink
reads at tap 12 as the uplink does. The two taps never mix within a job, and
``ch_read_single`` checks that the port is never claimed twice.

* DL Gram, ``L > 8``. Words 0 to 7 of a plane land in the Gram transpose and words 8 to 15 in the
  port 0 half of the filter transpose, in the bank of the plane. Planes alternate banks, so the
  reads of plane ``p + 1`` run while plane ``p`` is reduced.
* DL filter, ``L > 8``. The port 1 half of the filter transpose becomes a delay line of 16 words.
  A channel word enters it when it lands and reaches the last stage 16 cycles later, when its
  slot reaches the operand tap. The line shifts in every cycle from a landing until 15 cycles
  after the last one. For ``L <= 8`` the words take the uplink delay line.
* Precoding. The filter words are read at tap 16 on both ports and go straight into the operand
  build at tap 18, so the filter transpose is not used.

A precoding command stages the symbols of its window into the sample transpose, one sample word
per pass element, port 0 for even and port 1 for odd elements. The reads start in the first slot
of the command and run for 8 cycles at ``N >= 16`` and 16 at ``N = 8``, also after the command's
last slot. The transpose bank alternates by command. With ``Ls = max(Lp, 4)``, element
``elem_first + i`` of ``group`` lies in word ``smp_base + (o + Ls * i) / 16`` at lanes ``(o + Ls *
i) mod 16`` upwards, where ``o = (Ls * elem_first) mod 16``. Elements of ``group_next`` count from
``smp_base_next`` with ``o = 0``. The staging moves the element's ``Ls`` lanes down to lanes 0 to
``Ls - 1`` of its transpose entry, so the column operand of slot ``j`` is lane ``j`` of each
element. Two elements of one read pair are in the same word or in adjacent words, which the
sample banking always serves. Every plane command of a window stages the window again.

Passes
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - Phase
     - Issue slots
     - Shadow copy
     - Drain beats
   * - DL Gram, ``L <= 8``
     - As uplink Gram
     - last slot
     - ``L`` rows
   * - DL Gram, ``L > 8``
     - ``16 * P`` (16 per plane)
     - last slot
     - ``L`` rows
   * - DL filter, per plane
     - ``L``
     - last slot of the plane
     - ``L`` words
   * - Precoding
     - ``L``
     - slot ``L - 1``
     - 16 beats

The drain gate holds the command that follows a precoding command until the precoding drain is
done, so a precoding command is followed by ``16 - L`` idle cycles that belong to the next
command. A stream of precoding commands therefore takes 16 cycles per command, four cycles per
resource element at N = 64 and L = 16. A filter plane or a Gram pass that follows a precoding
command lasts at least 16 cycles.

Precoding has one more gate. It reads filter word ``(p, j)`` at tap 16 of its slot ``j``, two
cycles before its operand tap, so a command of plane ``p`` starts only when the counter of the
uplink filter-store gate of every slot it reads (loaded with ``ARRAY_FLT_TAIL`` by the write pass)
is at most ``17 + (P - 1 - p) * L``. Every word is then read at least two cycles after it was
presented for writing, one cycle more than the store needs. A precoding command of the last
plane that directly follows the write pass of its own group waits 10 cycles.

Drain
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Phase
     - Output
     - Rounding
   * - DL Gram
     - ``o_gram``, row ``i`` per cycle, ``last`` on row ``L - 1``
     - None. For ``L > 8`` row ``i`` comes from quadrants ``2 * (i / 8)`` and ``2 * (i / 8) + 1``
       side by side, without quadrant sums.
   * - Norm pass
     - ``o_norm``, word ``(p, j)`` per cycle, plane by plane, ``last`` on the last layer of the
       last plane
     - The word exponent ``x`` from the bit count of the largest of the ``2A`` parts, each part
       rounded by ``x`` with saturation, then the exact sum of the squares in ``energy``.
       ``coef_exp`` is the row shift of the coefficient store, which carries ``e0c_j`` in this
       pass. Nothing is written to the filter store.
   * - Write pass
     - ``o_flt_wr_*``, word ``p * L + j`` of slot ``group[0]``
     - As the uplink filter, by the row shift ``sh_j`` of the coefficient store. Lanes 8 to 15
       are 0 at ``N = 8``.
   * - Precoding
     - ``o_pre``, 16 beats
     - None, exact in 48 bits. At ``N >= 16`` beat ``t`` holds the 16 antennas of pass element
       ``t``. At ``N = 8`` it holds elements ``2t`` (``values[0..7]``) and ``2t + 1``
       (``values[8..15]``).

The bit count of a part ``v`` is that of ``v`` XOR its sign, which is ``n(v)`` of the numerics
chapter, so the largest one is found from the OR of the 32 parts. The norm path shares the shadow
read stage of the filter drain and then has five stages of its own (exponent, shift, round,
squares, two adder levels), so a norm beat leaves seven cycles after its shadow read. The write
pass keeps the uplink filter timing, so ``ARRAY_FLT_TAIL`` holds for it.

The values of an invalid element are zero, and bit 1 of ``elem_valid`` is 0 at ``N >= 16``.
``group`` and ``elem`` are those of the element slot that holds the beat, and ``pass_last`` marks
beat 15.

Coefficient store
~~~~~~~~~~~~~~~~~

At D = 16 the store holds four banks of 8 x 8 coefficients and two banks of eight row shifts.
For ``L <= 8`` banks 0 and 1 form the two uplink slots. For ``L > 8`` the four banks form one
slot, coefficient ``(j, l)`` in bank ``2 * (j / 8) + l / 8``, and the column read returns rows 0
to 7 for quadrants 0 and 1 and rows 8 to 15 for quadrants 2 and 3. ``o_coef_ready`` then stays low
from the last coefficient of a load until the filter command that uses it starts the drain of the
last fold of its last plane. Each group loads the store twice, ``e0c_j`` as the row shift of the norm load and
``sh_j`` of the write load.

D = 4
~~~~~

At D = 4 every downlink phase is folded as the uplink is. A command runs several folds over the
same operands, and each fold computes one tile of the output into the shadows and drains it. A
quadrant has two rows and two columns (``Q = 2``), so a fold covers at most eight output columns.
A Gram row of ``L > 8``, a norm or write word at ``N >= 16`` and a precoding beat at ``N >= 16``
each hold 16 values, and they are formed in two folds, the column halves ``c = 0`` and ``c = 1``,
which always run back to back. The drain keeps the unrounded values of the first half in a hold
register of 2 x 8 values (1,536 bits) and sends nothing for that fold. While it drains the second
half it reads the held values as lanes 0 to 7 and the shadows as lanes 8 to 15, so every beat
leaves the drain complete. The norm path therefore finds the word exponent from all ``2A`` parts
of the word, rounds them by it and sums their squares exactly as at D = 16, and every value equals
the D = 16 value bit for bit. Every beat has the format and meaning that it has at D = 16, and
the beats of a pass leave in the same order, with gaps between them, so ``sq_cvt`` and
``sq_post`` are unchanged.

Let ``T = ceil(L / 2)`` be the row tiles, ``C`` the column halves (2 at ``N >= 16``, 1 at
``N = 8``) and ``s`` an element slot of two pass elements. In quadrant ``q`` the rows ``i`` and
columns ``j`` run from 0 to 1.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 32 24

   * - Phase
     - Folds
     - Slots per fold
     - Cell ``(i, j)`` of quadrant ``q``
     - Drain beats per fold
   * - DL Gram, ``L <= 8``
     - The uplink Gram pass at D = 4
     -
     -
     - As uplink
   * - DL Gram, ``L > 8``
     - ``2T``, fold ``2t + c``
     - ``16 * P``, one antenna per slot
     - Layers ``2t + i`` and ``8c + 2q + j``
     - ``min(2, L - 2t)`` rows
   * - Norm and write pass, per plane
     - ``C * T``, fold ``C * t + c``
     - ``L``, one layer ``l`` per slot
     - Layer ``2t + i``, antenna ``8c + 2q + j``
     - ``min(2, L - 2t)`` words
   * - Precoding, ``N >= 16``
     - 4, fold ``2s + c``
     - ``L``, one layer per slot
     - Antenna ``8c + 2q + i``, element ``2s + j``
     - 2 (one per element)
   * - Precoding, ``N = 8``
     - 4, fold ``s``
     - ``L``, one layer per slot
     - Antenna ``2q + i``, element ``2s + j``
     - 1 (both elements)

The operands come from the same places as at D = 16. The Gram of ``L > 8`` reads every channel
word early into the Gram transpose (layers 0 to 7) and the port 0 half of the filter transpose
(layers 8 to 15), once per fold, and the bank alternates by plane window and, at ``P = 1``, by
fold. The filter passes take the channel words through the uplink delay line for ``L <= 8`` and
through the 16-word delay line for ``L > 8``, and rows ``2t`` and ``2t + 1`` of the coefficient column
``l``. For ``L > 8`` the coefficient store has the four banks of D = 16. Precoding reads filter
word ``p * L + l`` on both ports in every slot and takes the symbols of element ``2s + j`` from the
sample transpose, staged once per command as at D = 16 (two elements per cycle, two cycles at
``N >= 16`` and four at ``N = 8``). Element slots before ``quad_next`` read port 0 and the others
port 1, so a window straddles two groups at slot granularity.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - Drain at D = 4
   * - DL Gram
     - Row ``2t + i`` after fold ``c = 1``: ``values[0..7]`` from the hold, ``values[8..15]``
       from quadrant ``q`` column ``j`` at ``8 + 2q + j``. ``last`` on row ``L - 1``.
   * - Norm pass
     - Word ``(p, 2t + i)`` after fold ``c = 1`` (after every fold at ``N = 8``), through the norm
       path of D = 16. ``coef_exp`` is the row shift of row ``2t + i``, ``last`` on the last word.
   * - Write pass
     - Word ``p * L + 2t + i``, all 16 lanes rounded by ``sh`` of row ``2t + i`` and written in
       one beat.
   * - Precoding
     - At ``N >= 16`` fold ``c = 1`` sends elements ``2s`` and ``2s + 1`` as two beats of 16
       antennas. At ``N = 8`` every fold sends one beat of elements ``2s`` and ``2s + 1``. A
       command drains D = 4 beats, and ``pass_last`` marks the last.

Precoding has one gate more at D = 4. The staging of a command writes the transpose bank that the
precoding command two before it reads at the operand tap, 16 cycles after its issue slot. A
precoding command therefore starts no earlier than 17 cycles after the last slot of the precoding
command that used the same bank, which a counter per bank holds. At D = 16 the drain gate already
keeps precoding commands 16 cycles apart, so this gate is built only at D = 4. The filter-store
gate of precoding uses the plane length of the write pass, ``C * T * L``, in place of ``L``: a
command of plane ``p`` starts when the write tail of every slot that it reads is at most ``17 +
(P - 1 - p) * C * T * L``. Both precoding gates are checked at the first fold of a command
only.

With these rules a fold lasts ``max(L, beats)`` cycles, and a command leaves at most one drain
beat behind its last slot, which delays the next command by at most one cycle (at ``L = 1``,
after a precoding command at ``N >= 16``). A Gram pass takes ``F_G * P * W`` cycles as in the
uplink for ``L <= 8`` and ``32 * T * P`` for ``L > 8``, a filter pass ``C * T * L * P``, and a
precoding command ``4 * max(L, 2)``, or 16 when the staging gate holds it. The interface chapter
(Downlink cost) turns these into the admission cost. At N = 64 and L = 16 the group of G = 1 and
S = 12 takes 1,024 cycles of Gram, 2,048 of filter passes and 9,216 of precoding, which is 16
times its D = 16 figures.

The hold adds 1,536 bits and the two coefficient banks for ``L > 8`` add 4,096 bits to the D = 4
build.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``cmd_phase_known``, ``pass_done_known``
     - Include the three downlink phases.
   * - ``shape_supported``
     - L <= 16 in a downlink job.
   * - ``stage_bank_free``
     - At D = 4 every precoding operand read finds its transpose bank last written by the staging
       of its own command. The staging writes and operand reads are replayed at the cycles in
       which the bank sees them (``HBUF_RD_LAT`` and ``OP_TAP`` cycles after the sequencer
       output), each with the number of the command that made it.
   * - ``half_hold_pairs``
     - At D = 4 the drain of a second column half follows the drain of the first half of the same
       tile, and a first half never replaces a hold that has not been read.
   * - ``precode_fits``
     - A precoding command holds 1 to 16 elements at ``N >= 16`` and 1 to 32 at ``N = 8``.
   * - ``staging_free``
     - A precoding command never starts while the staging of the previous one runs.
   * - ``coef_single_slot``
     - No load into the single slot for ``L > 8`` while it is full.
   * - ``ch_read_single``, ``flt_read_single``
     - The channel port and the filter read ports are never claimed by two taps in one cycle.

Verification
~~~~~~~~~~~~

``dv/array/tb_array_dl.sv`` drives the array alone in downlink jobs at D = 16 and D = 4 with
behavioural buffers and an integer reference written from the numerics chapter. Every group runs a
DL Gram, a norm pass, a write pass and its precoding commands in the order of the scheduler, with
windows straddling into the next group. The bench checks every Gram row, every norm beat (word
exponent, energy, ``coef_exp``, order and ``last``), every filter word (rounded and saturated by
``sh_j``) and every valid precoding element exactly, and the number of beats of each kind. The
inputs contain full-scale negative channel, coefficient and symbol values, row shifts of -16 and
63, a norm row of small coefficients and an all-zero norm row, random values in the padding lanes
of the symbols and random coefficient and command stalls. It then compares the cycles that each
downlink phase owns with the downlink cost of the interface chapter (Downlink cost). It also
counts every owned cycle for the group of its command and checks each group against its own cost
at both sizes. The admitted precoding cycles include the gate allowance of every group. ``dv/array/run.sh`` runs the bench at both sizes (suites ``array`` and ``array4``).
The setup, the Gram and filter word checks and the drivers are those of ``tb_array``
(``sq_tb_array_shape.svh``, see the uplink Verification section).

.. list-table::
   :header-rows: 1
   :widths: 24 14 16 16 16 14

   * - Shape (groups of E elements)
     - D
     - Gram cycles (admitted)
     - Filter cycles (admitted)
     - Precoding cycles (admitted)
     - Result
   * - N = 64, L = 16, 5 x 24
     - 16
     - 320 (320)
     - 640 (640)
     - 512 (740)
     - exact
   * - N = 64, L = 9, 5 x 12
     - 16
     - 320 (320)
     - 360 (430)
     - 285 (420)
     - exact
   * - N = 16, L = 12, 3 x 24 and 12
     - 16
     - 64 (64)
     - 96 (128)
     - 84 (192)
     - exact
   * - N = 16, L = 16, 5 x 12
     - 16
     - 80 (80)
     - 160 (160)
     - 80 (180)
     - exact
   * - N = 64, L = 8, 5 x 24
     - 16
     - 160 (160)
     - 320 (400)
     - 480 (740)
     - exact
   * - N = 64, L = 4, 3 x 24 and 12
     - 16
     - 64 (64)
     - 128 (224)
     - 348 (528)
     - exact
   * - N = 16, L = 1, 5 x 12
     - 16
     - 53 (80)
     - 10 (160)
     - 19 (180)
     - exact
   * - N = 64, L = 1, 3 x 36
     - 16
     - 48 (48)
     - 24 (114)
     - 452 (636)
     - exact
   * - N = 8, L = 8, 5 x 36
     - 16
     - 64 (80)
     - 80 (160)
     - 100 (260)
     - exact
   * - N = 8, L = 1, 5 x 12
     - 16
     - 42 (80)
     - 10 (160)
     - 30 (180)
     - exact
   * - N = 8, L = 4, 3 x 48 and 24
     - 16
     - 40 (64)
     - 32 (128)
     - 60 (192)
     - exact
   * - N = 64, L = 16, 3 x 24
     - 4
     - 3,072 (3,072)
     - 6,144 (6,150)
     - 4,608 (4,668)
     - exact
   * - N = 64, L = 9, 3 x 12
     - 4
     - 1,920 (1,920)
     - 2,160 (2,166)
     - 1,296 (1,356)
     - exact
   * - N = 16, L = 12, 2 x 24 and 12
     - 4
     - 576 (576)
     - 864 (870)
     - 720 (780)
     - exact
   * - N = 16, L = 16, 3 x 12
     - 4
     - 768 (768)
     - 1,536 (1,542)
     - 576 (636)
     - exact
   * - N = 64, L = 8, 3 x 12
     - 4
     - 960 (960)
     - 1,536 (1,542)
     - 1,152 (1,212)
     - exact
   * - N = 32, L = 3, 4 x 12
     - 4
     - 256 (256)
     - 192 (200)
     - 312 (464)
     - exact
   * - N = 32, L = 2, 2 x 48 and 24
     - 4
     - 24 (24)
     - 48 (54)
     - 671 (1,020)
     - exact
   * - N = 16, L = 1, 4 x 12
     - 4
     - 16 (16)
     - 16 (24)
     - 105 (272)
     - exact
   * - N = 64, L = 1, 3 x 24
     - 4
     - 48 (48)
     - 48 (54)
     - 812 (1,212)
     - exact
   * - N = 8, L = 8, 3 x 24
     - 4
     - 96 (96)
     - 192 (198)
     - 288 (348)
     - exact
   * - N = 8, L = 1, 5 x 12
     - 4
     - 20 (20)
     - 10 (20)
     - 48 (260)
     - exact
   * - N = 8, L = 3, 2 x 24 and 12
     - 4
     - 48 (48)
     - 36 (42)
     - 104 (188)
     - exact

The precoding figures at D = 4 include the gate allowance of 20 cycles per group. The run checks
5,139 values, counts and cycle bounds at D = 16 and 2,978 at D = 4, and none fails (suites
``array`` and ``array4`` of ``make test``).
Because every group at N >= 16 holds a multiple of four elements, windows straddle two groups at
D = 4 only at N = 8, which the shapes of N = 8 cover.
