Implementation
==============

The block is implemented with the stock OpenROAD flow (OpenROAD-flow-scripts, found through
``$FLOW_HOME``) on the ASAP7 platform. One configuration and one SDC file in ``syn/`` serve both
builds: the full-size design (D = 16) is synthesized and timed, and a 4 by 4 array (D = 4) is taken
through layout. The array size is selected by the make variable ``D``, which the configuration
passes to ``sq_top`` as a top-level parameter.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``syn/config.mk``
     - Flow configuration for both sizes, selected by ``D`` (default 16). ``SQ_TOP`` names a unit
       to be synthesized on its own and ``SQ_RTL_DIR`` an RTL folder other than ``rtl/``.
   * - ``syn/constraint.sdc``
     - Clock and port constraints.
   * - ``syn/sta.tcl``
     - Static timing of the synthesized or routed database at both corners, run by the flow's
       OpenROAD with the flow's own variables. Writes its reports to ``timing/`` in the work
       folder.
   * - ``syn/report.sh``
     - Collects the figures into ``summary.txt`` in the work folder. It fails when a report or a
       section of one is missing and, after layout, when a check below fails.
   * - ``syn/Makefile``
     - The two targets below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Steps
   * - ``make -f syn/Makefile synth``
     - D = 16: flow synthesis, timing of the synthesized netlist at WC and BC, summary. Work folder
       ``build/syn/d16``.
   * - ``make -f syn/Makefile pnr``
     - D = 4: flow from synthesis to detailed route, timing of the routed database with extracted
       parasitics at WC and BC, summary and layout checks. Work folder ``build/syn/d4``.

``make pnr`` passes when every signal net is routed, the detailed router reports no DRC
violation, and the worst setup and hold slacks are both non-negative at WC and at BC. Both
targets take ``NUM_CORES`` (default ``nproc``) and ``RTL_DIR``, and they run the flow with
``TMPDIR=/tmp`` and a terminal type other than ``dumb``, because yosys-abc hangs otherwise.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value and reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, which reads the SystemVerilog packages and packed structs of the RTL.
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow still maps the logic with ABC after Yosys's own synthesis.
   * - ``ADDER_MAP_FILE``
     - Empty, so the platform's adder cells are not used.
   * - ``CORNER``, ``CORNERS``
     - ``WC`` is used for optimisation. Timing is reported at ``WC`` and ``BC``.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - The platform's NLDM libraries of the corner plus ``ADDITIONAL_LIBS``.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - Every macro the RAM wrappers can select (see below).
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the platform's fake macros have no layout.
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 % and 0.60.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - The flow default of 4,096 bits is kept (see Known limitations).

Constraints
-----------

One clock, ``i_clk``, is defined at 368.64 MHz (period 2,712.7 ps). Every other input, including
the synchronous reset ``i_rst_n``, has input delays relative to ``i_clk``, and every output has
output delays. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs load 2 fF.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Port delay
     - Maximum
     - Minimum
   * - Input delay
     - 813.8 ps (30 % of the period)
     - 40 ps
   * - Output delay
     - 813.8 ps (30 % of the period)
     - 0 ps

The SDC contains no timing exception.

Memory mapping
--------------

The flow refuses an inferred memory over 4,096 bits. The configuration therefore defines
``SQ_ASAP7_MACROS``, and with it the wrappers ``sq_ram_sp`` and ``sq_ram_1r1w`` build every array
of 4,096 bits or more from the platform's macros. Simulation, lint and the ``elab`` target do not
define it and always use the flop model. Each wrapper chooses, among the macros of its kind, the
tiling with the fewest macros, and then the one with the least macro area. Macros are placed side
by side for width and stacked for depth, with the last column or row partly used where the shape
does not divide. Smaller arrays stay in flops.

The macros do not hold their read data after a write or an idle cycle, whereas the wrappers do.
Each mapped wrapper therefore adds a register of its own width that keeps the last word read, and
a multiplexer after the macro output. Read data still appears one cycle after the read enable and
is held until the next read. Where the one-read one-write macro is read and written at the same
address in one cycle, the old word is assumed to be returned, as in the flop model.

.. list-table::
   :header-rows: 1
   :widths: 12 28 10 8 28 14

   * - Wrapper
     - Use
     - Words x bits
     - Count
     - Macros per wrapper
     - Bits used
   * - ``sq_ram_sp``
     - ``u_hbuf`` channel and sample banks
     - 64 x 256
     - 56
     - 1 ``fakeram7_64x256``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_hbuf`` filter copies
     - 128 x 512
     - 2
     - 8 ``fakeregfile_128x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_gj.u_store`` banks
     - 64 x 64
     - 32
     - 1 ``fakeregfile_64x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_cvt.u_load`` Gram banks
     - 128 x 96
     - 16
     - 2 ``fakeregfile_128x64``
     - 75 %
   * - ``sq_ram_1r1w``
     - ``u_cvt.u_load`` diagonal and load stores, ``u_post`` SINR store
     - 128 x 32
     - 3
     - 1 ``fakeregfile_128x64``
     - 50 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` beat queue
     - 64 x 578
     - 1
     - 10 ``fakeregfile_64x64``
     - 90 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` request queue
     - 64 x 83
     - 1
     - 2 ``fakeregfile_64x64``
     - 65 %

This gives 151 macros. Every shape has a mapping, but the 128 x 32, 64 x 83 and 128 x 96 stores
leave a third to a half of their macros unused and would map exactly at 64 or 128 bits wide. The
remaining wrappers (queues of 8 to 32 words and the DMA address stores) stay in flops.

RAMs
----

Every array of 4,096 bits or more sits behind ``sq_ram_sp`` or ``sq_ram_1r1w`` and is built from
the platform's macros when ``SQ_ASAP7_MACROS`` is defined, except the array unit's operand staging,
which is written as registers. The tables give each array's shape per wrapper, the macros that the
tiling rule of the wrappers selects, and the area. A macro's area is the product of the ``SIZE``
line of its LEF view: ``fakeram7_64x256`` 1,556.1 um2, ``fakeregfile_128x64`` 280.9 um2 and
``fakeregfile_64x64`` 234.1 um2. The macro counts were taken by elaborating ``sq_top`` at D = 16 in
Yosys with ``SQ_ASAP7_MACROS`` defined and black-box views of the macros. No make target runs this
count.

.. list-table::
   :header-rows: 1
   :widths: 17 8 10 7 15 8 35

   * - RAM
     - Unit
     - Words x bits
     - Wrappers
     - Macros
     - Area (um2)
     - Reason for the size
   * - Channel slots (``u_hbuf.g_ch``)
     - ``sq_hbuf``
     - 64 x 256
     - 32
     - 32 ``fakeram7_64x256``
     - 49,795
     - Sixteen slots of 64 words of 512 bits, one per group from its channel fetch until its
       filter is formed. A slot holds ``P * L`` words, 32 in uplink at 64 x 8 and 64 in downlink
       at 64 x 16. Each slot has its own macros, so a DMA write and an array read of one cycle
       never meet.
   * - Sample buffer (``u_hbuf.g_smp``)
     - ``sq_hbuf``
     - 64 x 256
     - 24
     - 24 ``fakeram7_64x256``
     - 37,346
     - A ring of 768 words in twelve banks, so that two DMA beat writes and the array's staged
       read of one cycle land in different macros. A reference group takes 576 words, and the
       ring runs about 1.3 groups ahead of detection.
   * - Filter copies (``u_hbuf.g_flt``)
     - ``sq_hbuf``
     - 128 x 512
     - 2
     - 16 ``fakeregfile_128x64``
     - 4,494
     - Two filter slots of 64 words, enough for the downlink filter at 64 x 16 (the uplink filter
       at 64 x 8 takes 32). The two copies hold the same data and serve the two reads of a pass
       that straddles two groups.
   * - Matrix slots (``u_gj.u_store``)
     - ``sq_gj``
     - 64 x 64
     - 32
     - 32 ``fakeregfile_64x64``
     - 7,491
     - Eight slots of a 16 x 16 binary32 matrix, four banks per slot for the four lanes.
   * - Gram store (``u_cvt.u_load.g_bank``)
     - ``sq_cvt``
     - 64 x 192
     - 8
     - 24 ``fakeregfile_64x64``
     - 5,618
     - The strict upper triangle of a raw Gram matrix (96-bit elements) for each of the eight
       matrix slots, folded into eight words. The scheduler issues a Gram whenever a matrix slot
       is free, so all eight can wait for the streamer. A whole row is written in one cycle,
       which sets the eight bank pairs.
   * - Diagonal store (``u_cvt.u_load.u_diag_ram``)
     - ``sq_cvt``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - The converted diagonal of every row of every matrix slot, read by the header engine.
   * - Loaded diagonal (``u_cvt.u_load.u_load_ram``)
     - ``sq_cvt``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - Indexed like the diagonal store. Only two matrices are live at a time, but a store of two
       matrices (1,024 bits) would stay in flops and take more area than the macro.
   * - SINR store (``u_post.u_sinr_ram``)
     - ``sq_post``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - Eight layers for each of the 16 group-table entries. A group holds its entry from the
       first read-out of its inverse until its record is issued, and a full table stalls the
       read-out. The downlink column scale will need 16 values per entry.
   * - Beat queue (``u_post.u_pack.u_beat_queue``)
     - ``sq_post``
     - 64 x 526
     - 1
     - 9 ``fakeregfile_64x64``
     - 2,107
     - Four output credits of one detection pass each, and a pass closes at most 16 beats.
   * - Request queue (``u_post.u_pack.u_req_queue``)
     - ``sq_post``
     - 64 x 64
     - 1
     - 1 ``fakeregfile_64x64``
     - 234
     - Four passes of at most eight bursts need 32 entries. At 64 bits, 64 entries is the
       smallest depth that maps to a macro.

The 141 macros take 107,928 um2, of which the two buffers of ``sq_hbuf`` built from
``fakeram7_64x256`` take 87,141 um2.

The operand staging of the array unit is written as register arrays. Their area below counts
only the storage flops (``DFFHQNx1_ASAP7_75t_R``, 0.2916 um2), without write enables and read
multiplexers.

.. list-table::
   :header-rows: 1
   :widths: 30 10 16 12 32

   * - Register array
     - Unit
     - Banks x bits
     - Area (um2)
     - Content
   * - ``u_array.u_stage.smp_r``
     - ``sq_array``
     - 2 x 16,384
     - 9,555
     - Sample transpose, 32 elements of 16 antennas per bank
   * - ``u_array.u_stage.flt_r``
     - ``sq_array``
     - 2 x 8,192
     - 4,778
     - Filter transpose
   * - ``u_array.u_stage.gram_r``
     - ``sq_array``
     - 2 x 4,096
     - 2,389
     - Gram transpose
   * - ``u_array.u_coef.value_r``
     - ``sq_array``
     - 2 x 2,048
     - 1,194
     - Filter coefficients

Wrappers below 4,096 bits stay in flops. The queues of the conversion unit are sized as
follows, with their storage flops counted as above.

.. list-table::
   :header-rows: 1
   :widths: 32 14 12 42

   * - Queue
     - Words x bits
     - Area (um2)
     - Reason for the size
   * - ``u_cvt.u_coef.u_elem_queue``
     - 32 x 83
     - 774
     - Two rows of up to 16 scaled elements, because a row is converted only once its last
       element is known.
   * - ``u_cvt.u_coef.u_fac_queue``
     - 32 x 54
     - 504
     - Factors of two 16-layer groups.
   * - ``u_cvt.u_coef.u_row_queue``
     - 32 x 18
     - 168
     - One entry for each row in the element queue.
   * - ``u_cvt.u_load.u_out_queue``, ``u_cvt.u_coef.u_out_queue``
     - 8 x 76, 8 x 58
     - 177, 135
     - Converter results in flight when the inversion engine or the array stops taking them.
   * - ``u_cvt.u_load.u_mat_queue``
     - 8 x 49
     - 114
     - One entry per matrix slot.

The address stores of ``sq_dma`` (32 x 64 per read manager, 16 x 64 per write manager) also stay
in flops. Note that at 0.29 um2 per bit an array in flops takes more area than one
``fakeregfile_64x64`` from about 800 bits on.

Results
-------

The runs below used a copy of ``rtl/`` taken before the latest unit changes, with an earlier
version of the wrappers that selected macros by area alone and was enabled by ``SYNTHESIS``. The
figures must be repeated on the current RTL.

Full size
^^^^^^^^^

``make -f syn/Makefile synth`` did not complete. The flow's memory check stopped it after
35 minutes (peak memory 2.8 GB), because Yosys infers the double-buffered registers of the array
unit as memories. The first three below are over the limit and the last one is at it.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Register array
     - Words x bits
     - Bits
   * - ``u_array.u_stage.smp_r``
     - 2 x 16,384
     - 32,768
   * - ``u_array.u_stage.flt_r``
     - 2 x 8,192
     - 16,384
   * - ``u_array.u_stage.gram_r``
     - 2 x 4,096
     - 8,192
   * - ``u_array.u_coef.value_r``
     - 2 x 2,048
     - 4,096

A second run with ``SYNTH_MEMORY_MAX_BITS=32768`` on the command line was stopped after
23 minutes, still in Yosys's coarse passes, because it could not finish in the time available.
There is no cell count, area or slack for the whole top.

The array sub-units whose size follows ``D`` were then synthesized on their own at D = 16, with the
flow commands of ``make -f syn/Makefile synth-unit UNIT=<unit>`` and
``SYNTH_MEMORY_MAX_BITS=32768``, and so was one multiply-accumulate cell (``sq_array_cell``, which
has no ``D`` and needs ``VERILOG_TOP_PARAMS=`` as well). Their ports carry the same input and output
delays as the top, so port-to-register paths are budgeted as if each unit sat at the chip boundary.
The netlist has no wire parasitics and its high-fanout nets are not yet buffered.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 12 12 14 14

   * - Unit
     - Cells
     - Area (um2)
     - Sequential
     - Synthesis
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
   * - ``sq_array_drain``
     - 169,059
     - 17,496
     - 13.9 %
     - 18 min, 0.7 GB
     - +776.5 / +984.0
     - +71.6 / +36.7
   * - ``sq_array_stage``
     - 434,860
     - 54,924
     - 39.4 %
     - 47 min, 1.5 GB
     - +551.2 / +826.3
     - +30.2 / +35.4
   * - ``sq_array_coef``
     - 22,169
     - 3,090
     - 49.9 %
     - 2 min, 0.2 GB
     - +714.0 / +911.8
     - +48.4 / +44.8
   * - ``sq_array_seq``
     - 3,465
     - 451
     - 32.6 %
     - 1 min, 0.2 GB
     - +1,008.9 / +1,472.9
     - +80.4 / +45.2
   * - ``sq_sched``
     - 4,118
     - 528
     - 29.1 %
     - 1 min, 0.2 GB
     - +766.8 / +957.5
     - +61.8 / +45.2
   * - ``sq_array_cell``
     - 8,553
     - 1,033
     - 10.3 %
     - 1 min, 0.2 GB
     - +535.7 / +1,254.6
     - +81.4 / +45.6

No path of these units fails. The worst setup path of ``sq_array_drain`` at WC runs from the
input ``i_shadow`` into ``pair23_r`` with 776.5 ps to spare, and its worst register-to-register
path (``beat_r`` to ``pair01_r``) has 1,336.7 ps. The worst path of ``sq_array_stage`` at WC is
combinational from ``i_op`` to ``o_row`` (551.2 ps left after both port budgets), and its
register-to-register paths keep more than 2.5 ns. The cell's worst path is its multiplier, from
``i_row_im`` into ``k3_r`` (535.7 ps left after the input budget), and the array at D = 16 holds
256 such cells, about 2.2 million cells and 264,000 um2 before the quads' own logic. In the
three smaller units the worst paths start at ports (``i_rd_slot``, ``i_job``, ``i_term``).
OpenSTA took about 38 minutes over the ``sq_array_drain`` netlist and a few minutes over the
others. ``sq_array_quad`` and ``sq_array``
themselves, and the units whose size does not depend on ``D``, were not run at D = 16.

Layout at D = 4
^^^^^^^^^^^^^^^

``make -f syn/Makefile pnr`` did not get past synthesis. After Yosys's own passes (about 40
minutes), ABC had been mapping 790,551 generic gates for 82 minutes when the run was stopped,
because placing a block of this size was expected to exceed the 24 GB of the machine. There is no
floorplan, placement, route or layout check, and the timing and check stages of ``pnr`` (``sta.tcl``
on the routed database and ``report.sh pnr``) have never run.

Known limitations
-----------------

* ``make -f syn/Makefile synth`` fails at the memory check until the register arrays listed above
  are written so that Yosys does not infer memories (for example as packed arrays). The
  configuration keeps the flow's limit of 4,096 bits on purpose.
* Even at D = 4 the block is far beyond the 40,000 cells at which layout must go unit by unit, so
  ``make pnr`` at D = 4 is not expected to finish in about an hour. The unit split for layout is
  not defined yet.
* Timing of a synthesized netlist has no wires and unbuffered high-fanout nets, and it is slow on
  these netlists.
* The fakeregfile Liberty files have one typical characterisation (25 C), which is used at both
  corners. The fake macros' timing is not physical.
* The repository has no simulation models of the macros, which the gate-level test of a netlist
  needs. The platform's fakeregfile Verilog models have one address port and do not match their
  LEF and Liberty views.
* The read-hold registers add about 19,700 flops over the 151 macros.
* The macro branch of the wrappers has been checked only by a throw-away testbench (random traffic
  against a reference model, with behavioural stand-ins for the macros) covering one-macro,
  side-by-side and stacked tilings.
* The port delays (30 % of the period maximum, 40 ps and 0 ps minimum) are assumptions, since no
  SoC budget has been given.
