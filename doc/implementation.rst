Implementation
==============

The block is implemented with the stock OpenROAD flow (OpenROAD-flow-scripts, found through
``$FLOW_HOME``) on the ASAP7 platform. One configuration and one SDC file in ``syn/`` serve both
builds: the full-size design (D = 16) is synthesized and timed, and a 4 by 4 array (D = 4) is taken
through layout. The array size is selected by the make variable ``D``, which the configuration
passes to ``sq_top`` as a top-level parameter. The full-size top is too large for one synthesis
run, so it is synthesized unit by unit from the same configuration and SDC (see Results).

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``syn/config.mk``
     - Flow configuration for both sizes, selected by ``D`` (default 16). ``SQ_TOP`` names a unit
       to be synthesized on its own, ``SQ_PARAMS`` replaces the top-level parameters and
       ``SQ_RTL_DIR`` names an RTL folder other than ``rtl/``.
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
     - The targets below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Steps
   * - ``make synth``
     - D = 16: flow synthesis, timing of the synthesized netlist at WC and BC, summary. Work folder
       ``build/syn/d16``.
   * - ``make synth-unit UNIT=<unit>``
     - The same steps for one module as the top, at its own parameter defaults, which are those of
       the D = 16 build. Work folder ``build/syn/units``, reports and summary in
       ``timing/<unit>``.
   * - ``make synth-units``
     - ``synth-unit`` for every unit of the split (``UNITS``), several at a time under ``make -j``.
   * - ``make pnr``
     - D = 4: flow from synthesis to detailed route, timing of the routed database with extracted
       parasitics at WC and BC, summary and layout checks. Work folder ``build/syn/d4``.

``make pnr`` passes when every signal net is routed, the detailed router reports no DRC
violation, and the worst setup and hold slacks are both non-negative at WC and at BC. The targets
take ``NUM_CORES`` (default ``nproc``) and ``RTL_DIR``, and they run the flow with
``TMPDIR=/tmp`` and a terminal type other than ``dumb``, because yosys-abc hangs otherwise. The
flow itself always runs with ``-j1``, because under a parallel make its rule for the two Yosys
outputs starts one Yosys run for each. The flow does not elaborate the design again when only
``syn/config.mk`` has changed, so each target first deletes an elaborated copy older than that
file.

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
   * - ``SYNTH_SLANG_ARGS``
     - ``--no-implicit-memories``. Without it slang makes a memory of every unpacked array, and
       the operand staging of the array (up to 32,768 bits) fails the memory limit below. Register
       arrays therefore stay flops, and the buffers that are RAMs are macros in the wrappers.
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
     - The flow default of 4,096 bits is kept. Only the three 1,024-bit seed tables of the
       reciprocal and reciprocal square root are still inferred as (read-only) memories.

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

The SDC contains no timing exception. The reset net is not buffered before placement, so
``sta.tcl`` sets a false path from ``i_rst_n`` when it times a synthesized netlist. The routed
netlist is timed with the reset paths.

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

Full size
^^^^^^^^^

The whole top at D = 16 does not fit one synthesis run. A ``make synth`` run took 35 minutes and
2.5 GB to get through Yosys's coarse passes, on a shared machine that gave it about half of one
core, and then stopped at the memory check because its elaborated design predated
``SYNTH_SLANG_ARGS``. Technology mapping of about three million cells (2.15 million of them in
the 256 array cells) was still ahead, so the top was not run again.

The full-size design is therefore synthesized unit by unit with ``make synth-units``, from the
configuration and SDC of the top. Every unit of ``sq_top`` is run except ``sq_array``, which holds
the 256 cells and is nearly as large as the top. The array is covered instead by its sub-units
(``sq_array_stage``, ``sq_array_drain``, ``sq_array_coef``, ``sq_array_seq``) and by one
multiply-accumulate cell (``sq_array_cell``). The quads (``sq_array_quad``, with the operand
registers and pre-adds) and the wiring module ``sq_array`` are not synthesized at D = 16.

A unit's ports carry the port delays of the top, so a path from or to a port is budgeted as if
the unit sat at the chip boundary. The netlists have no wire parasitics and are timed with ideal
clocks. ABC buffers high-fanout nets while it maps them, and the flow's own buffering and sizing
follow only at floorplan. Area is the OpenROAD design area, including macros.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 20 14 14 14

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Setup WNS / TNS at WC (ps)
     - Setup WNS / TNS at BC (ps)
     - Hold WNS at WC / BC (ps)
   * - ``sq_csr``
     - 5,248
     - 735
     - none
     - +1,414.8 / 0.0
     - +1,670.6 / 0.0
     - +49.7 / +45.2
   * - ``sq_jobq``
     - 13,914
     - 2,098
     - none
     - +971.1 / 0.0
     - +1,451.6 / 0.0
     - +33.0 / +36.4
   * - ``sq_dma``
     - 61,856
     - 8,774
     - none
     - +618.6 / 0.0
     - +864.5 / 0.0
     - +33.8 / +36.9
   * - ``sq_hbuf``
     - 155,141
     - 111,169
     - 56 ``fakeram7_64x256``, 16 ``fakeregfile_128x64``
     - +1,084.3 / 0.0
     - +1,481.7 / 0.0
     - +17.8 / +3.4
   * - ``sq_array_stage``
     - 441,078
     - 54,956
     - none
     - not timed
     - not timed
     - not timed
   * - ``sq_array_drain``
     - 171,783
     - 17,984
     - none
     - +759.8 / 0.0
     - +998.0 / 0.0
     - +71.4 / +36.7
   * - ``sq_array_coef``
     - 22,469
     - 3,166
     - none
     - +714.0 / 0.0
     - +911.6 / 0.0
     - +60.9 / +51.0
   * - ``sq_array_seq``
     - 3,448
     - 451
     - none
     - +982.4 / 0.0
     - +1,462.6 / 0.0
     - +80.4 / +45.2
   * - ``sq_array_cell``
     - 8,401
     - 1,015
     - none
     - +422.7 / 0.0
     - +1,197.1 / 0.0
     - +92.6 / +45.6
   * - ``sq_cvt``
     - 61,286
     - 17,810
     - 34 ``fakeregfile_128x64``
     - +19.9 / 0.0
     - +892.3 / 0.0
     - +5.1 / -2.8
   * - ``sq_gj``
     - 255,539
     - 40,430
     - 32 ``fakeregfile_64x64``
     - +870.0 / 0.0
     - +981.9 / 0.0
     - +28.1 / +19.7
   * - ``sq_fpu``
     - 52,516
     - 7,076
     - none
     - +769.0 / 0.0
     - +932.5 / 0.0
     - +49.9 / +36.7
   * - ``sq_sched``
     - 4,606
     - 612
     - none
     - +852.4 / 0.0
     - +969.4 / 0.0
     - +57.2 / +36.7
   * - ``sq_post``
     - 147,639
     - 21,122
     - 1 ``fakeregfile_128x64``, 12 ``fakeregfile_64x64``
     - +647.3 / 0.0
     - +913.8 / 0.0
     - +25.9 / -2.0

The timing run of ``sq_array_stage`` did not finish in the time available. Its synthesis took
107 minutes on the shared machine, and OpenSTA had not finished with the 441,078-cell netlist
when the figures were taken, so its cells and area are those of Yosys.

No setup path of the units timed fails at either corner. The tightest is in ``sq_cvt`` at WC
(+19.9 ps), from the port ``i_gram`` into the first stage of the diagonal converter
(``u_load.u_diag_fix2f.s1_mag_r``). Half a nanosecond of that path is the unbuffered port net,
which drives 34 loads from the modelled ``BUFx2`` driver. Elsewhere the worst paths also start at
ports, and the worst register-to-register paths keep more than 1.1 ns. The cell's two 48-bit
additions in one stage (``k1_r`` and ``k3_r`` into ``acc_re_r``) keep 1,109.1 ps at WC, and its
worst path is a multiplier input (``i_col_sum`` into ``k3_r``, +422.7 ps after the input budget).
The issue register of ``sq_fpu`` feeds every operator, and its paths keep at least 1,444.4 ps,
the unit's worst register-to-register slack (inside the reciprocal square root).

Two units miss hold at BC, both on the write data of a register-file macro, whose Liberty view
asks for 50 ps of hold. In ``sq_cvt`` (-2.8 ps, TNS -3,716.7 ps) the data comes straight from
the port ``i_gram`` with its 40 ps minimum input delay, and in ``sq_post`` (-2.0 ps, TNS -70.4 ps)
from the register ``u_factor.o_sinr`` (48 ps clock to output) into the SINR store. The flow's
hold repair after clock-tree synthesis adds this delay, so the RTL is not changed. Every other
hold slack is positive.

At D = 16 the array holds 256 cells, which from the cell's figures come to about 2.15 million
cells and 260,000 um2 before the quads and the sub-units above.

The units contain 151 macros, as the memory mapping above gives.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Macro
     - Count
     - Units
   * - ``fakeram7_64x256``
     - 56
     - ``sq_hbuf`` (channel and sample banks)
   * - ``fakeregfile_128x64``
     - 51
     - ``sq_hbuf`` (16, filter copies), ``sq_cvt`` (34, Gram banks, diagonal and load
       stores), ``sq_post`` (1, SINR store)
   * - ``fakeregfile_64x64``
     - 44
     - ``sq_gj`` (32, slot banks), ``sq_post`` (12, beat and request queues)

Layout at D = 4
^^^^^^^^^^^^^^^

``make -f syn/Makefile pnr`` did not get past synthesis. After Yosys's own passes (about 40
minutes), ABC had been mapping 790,551 generic gates for 82 minutes when the run was stopped,
because placing a block of this size was expected to exceed the 24 GB of the machine. There is no
floorplan, placement, route or layout check, and the timing and check stages of ``pnr`` (``sta.tcl``
on the routed database and ``report.sh pnr``) have never run.

Known limitations
-----------------

* The whole top at D = 16 does not fit one synthesis run, so no path between units is timed.
  ``sq_array_quad`` and ``sq_array`` are not synthesized at D = 16, so the operand registers of a
  quad, each of which drives eight cells, are not timed either.
* With ``--no-implicit-memories`` the memory limit of the flow no longer catches a large register
  array outside the wrappers. Such an array shows up as flops in the unit's area instead.
* Even at D = 4 the block is far beyond the 40,000 cells at which layout must go unit by unit, so
  ``make pnr`` at D = 4 is not expected to finish in about an hour. The unit split for layout is
  not defined yet.
* Timing of a synthesized netlist has no wires and ideal clocks, and its high-fanout nets carry
  only the buffers that ABC inserts. OpenSTA takes tens of minutes over the larger array units.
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
