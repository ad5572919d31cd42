Microarchitecture
=================

Suqian-MIMO is built from ten units on one clock. ``sq_top`` instantiates them and, besides
wiring, holds only the two register stages of the reset (``sq_reset``) and the gates with which the
first stage closes the handshake outputs, so that no path of the reset spans the die within one
cycle (interface chapter, Reset). The array dimension ``D`` and the Gauss-Jordan lane count are
its parameters.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Function
   * - ``sq_csr``
     - APB4 registers, ring pointers, interrupt, last-job status and error, cycle counters.
   * - ``sq_jobq``
     - Descriptor fetch and status write-back on the 256-bit manager, field checks, admission,
       job sequencing, abort and termination.
   * - ``sq_dma``
     - The two 512-bit managers: tagged reads that land straight in the buffers, sample and
       record writes, response errors.
   * - ``sq_hbuf``
     - Channel slots, the filter ping-pong and the sample buffer, banked for the array and the
       DMA.
   * - ``sq_array``
     - The D x D complex multiply-accumulate array with operand staging, coefficient store,
       shadow accumulators and drain.
   * - ``sq_sched``
     - Per-group pipeline state, credits and array time-slicing.
   * - ``sq_cvt``
     - Gram to binary32 with loading and pivot reference, inverse to 16-bit coefficients with
       folded factors and row exponents.
   * - ``sq_gj``
     - Gauss-Jordan inversion of up to eight interleaved matrices on four complex lanes.
   * - ``sq_fpu``
     - binary32 operators, shared by the conversion and factor units.
   * - ``sq_post``
     - Per-layer factors, output shift and packing, group records.

Per-group pipeline
------------------

Each resource-block group passes through the stages
``FETCH_H -> GRAM -> CVT_IN -> INV -> FACTOR -> CVT_OUT -> FILTER -> APPLY -> PACK -> WRITE``.
Groups enter and leave every stage in order, except for a retry. The scheduler holds a channel
slot from FETCH_H until the group's filter is formed, a matrix slot from GRAM until the second
read-out of the inverse, a filter slot (group index parity) from FILTER until the group's last
detection pass, sample-buffer space per fetched symbol, and one output credit per detection pass.

A downlink group passes through
``FETCH_H -> DL_GRAM -> CVT_IN -> INV -> CVT_NORM -> NORM -> SCALE -> CVT_WRITE -> WRITE ->
PRECODE -> PACK -> WRITE_OUT``, with the layer symbols fetched beside it. The norm pass measures
each precoder column, ``sq_post`` turns the column energies into the column scales, and the write
pass stores the precoder with the scales folded in (numerics chapter, Downlink signal chain).

The inverse of a group is read out of the Gauss-Jordan engine twice, in tag order. In an uplink
job the first read-out goes to the factor unit, which computes ``s_k``, ``mu_k``, ``d_k``,
``SINR_k``, the filter exponent ``g_k`` and the output shift ``r_k``. The second read-out goes to
the conversion unit, which folds ``d_k`` into the row, picks the row exponent ``e_k`` and sends
the 16-bit coefficients and the drain shift ``sh_k`` to the array's coefficient store. In a
downlink job the first read-out goes to the conversion and factor units together (norm load), and
the second to the conversion unit once the column scales are known (write load). The matrix slot
is freed after the second read-out.

The scheduler issues Gram passes for groups ahead as soon as their channel has landed and a
matrix slot is free, a filter pass for group ``k+1`` as soon as its coefficients are in the array
and a filter slot is free, and otherwise detection passes for group ``k``. Exactly one phase
issues into the array in any cycle. A retry requested by the engine is served before any other
array work, reusing the group's channel and matrix slots.

Termination
-----------

An abort or a read or sample-write error raises the termination request. Issue of fetches and
array work stops, every outstanding AXI transaction completes (read data is discarded), the
array drain, conversion, engine and factor unit are emptied and every credit is cleared. The
scheduler then signals the end of the flush, and the record sequencer writes one record with the
termination status for every group whose record was not yet issued, in order. Every command and
drained value carries the job epoch, so a value of an earlier job is dropped.

.. include:: units/jobq.rst
.. include:: units/csr.rst
.. include:: units/dma.rst
.. include:: units/hbuf.rst
.. include:: units/sched.rst
.. include:: units/array.rst
.. include:: units/cvt.rst
.. include:: units/gj.rst
.. include:: units/fpu.rst
.. include:: units/post.rst
.. include:: numerics.rst
