Implementation
==============

The block is implemented with the stock OpenROAD flow (OpenROAD-flow-scripts, found through
``$FLOW_HOME``) on the ASAP7 platform. One configuration and one SDC file in ``syn/`` serve both
builds: the full-size design (D = 16) is synthesized and timed, and a 4 by 4 array (D = 4) is taken
through layout. The array size is selected by the make variable ``D``, which the configuration
passes to ``sq_top`` as a top-level parameter. The full-size top (about three million cells) is
too large for one synthesis run, so ``make synth`` synthesizes and times it as a split from the
same configuration and SDC: every unit of ``sq_top`` except the array on its own, and the array at
D = 16 as its sub-units and one quad (see Results).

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
     - Collects the figures into ``summary.txt`` in the work folder. It fails when a report, a
       section of one or a figure in it is missing, and when a check below fails.
   * - ``syn/Makefile``
     - The targets below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Steps
   * - ``make synth``
     - D = 16: ``synth-units``, then one summary of every run of the split (slack at WC and BC,
       cells and area by unit with the quad counted four times, macros by unit, peak memory and
       wall time of each step). Summary ``build/syn/units/summary.txt``.
   * - ``make synth-units``
     - ``synth-unit`` for every unit of the split (``UNITS``), several at a time under ``make -j``.
   * - ``make synth-unit UNIT=<unit>``
     - One module as the top, at its own parameter defaults, which are those of the D = 16 build:
       flow synthesis, timing of the synthesized netlist at WC and BC, and a summary with the
       worst paths. Work folder ``build/syn/units``, reports and summary in ``timing/<unit>``.
       Every flow step runs under ``/usr/bin/time -v``, whose output is kept next to the reports.
   * - ``make pnr``
     - D = 4: flow from synthesis to detailed route, timing of the routed database with extracted
       parasitics at WC and BC, summary and layout checks. Work folder ``build/syn/d4``.

``make synth`` fails when a run has negative setup slack at WC or at BC. Hold slack before
clock-tree synthesis is reported but does not fail the target, because the flow repairs hold only
after the clock tree is built. ``make pnr`` passes when every signal net is routed, the detailed
router reports no DRC violation, and the worst setup and hold slacks are both non-negative at WC
and at BC. The targets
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
   * - ``VERILOG_FILES``, ``SYNTH_HIERARCHICAL``
     - For ``sq_array_quad`` and ``sq_array`` only, the multiply-accumulate cell is read as the
       netlist of the ``sq_array_cell`` run, which must come first, and ``SYNTH_HIERARCHICAL`` is
       1 so that each cell stays a module. The front end gives every instance its own module, so
       a cell read as RTL would be mapped once per instance. Timing is unaffected, because the
       netlist is flattened when it is loaded.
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

The SDC contains no timing exception. ``sta.tcl`` sets one, a false path from ``i_rst_n``, and
only when it times a synthesized netlist. Before placement the reset net drives every control
register of a unit with no buffer, so its transition time would set the worst slack of every
unit without saying anything about the logic. The routed netlist is timed with the reset paths.
The clock period is never changed.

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
     - 64 x 192
     - 8
     - 3 ``fakeregfile_64x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_cvt.u_load`` diagonal and load stores, ``u_post`` SINR store
     - 128 x 32
     - 3
     - 1 ``fakeregfile_128x64``
     - 50 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` beat queue
     - 128 x 526
     - 1
     - 9 ``fakeregfile_128x64``
     - 91 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` request queue
     - 64 x 64
     - 1
     - 1 ``fakeregfile_64x64``
     - 100 %

This gives 141 macros, the count that ``make synth`` reports. The three 128 x 32 stores leave half
of their macros unused. The remaining wrappers (queues of 8 to 64 words and the DMA address stores)
stay in flops.

RAMs
----

Every array of 4,096 bits or more sits behind ``sq_ram_sp`` or ``sq_ram_1r1w`` and is built from
the platform's macros when ``SQ_ASAP7_MACROS`` is defined, except the array unit's operand staging,
which is written as registers. The tables give each array's shape per wrapper, the macros that the
tiling rule of the wrappers selects, and the area. A macro's area is the product of the ``SIZE``
line of its LEF view: ``fakeram7_64x256`` 1,556.1 um2, ``fakeregfile_128x64`` 280.9 um2 and
``fakeregfile_64x64`` 234.1 um2. The macro counts are those of the synthesized units
(``make synth``, see Results).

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
     - 128 x 526
     - 1
     - 9 ``fakeregfile_128x64``
     - 2,528
     - Eight output credits (``DL_OUT_CREDITS``) of at most 16 beats each.
   * - Request queue (``u_post.u_pack.u_req_queue``)
     - ``sq_post``
     - 64 x 64
     - 1
     - 1 ``fakeregfile_64x64``
     - 234
     - Four passes of at most eight bursts need 32 entries. At 64 bits, 64 entries is the
       smallest depth that maps to a macro.

The 141 macros take 108,350 um2, of which the two buffers of ``sq_hbuf`` built from
``fakeram7_64x256`` take 87,142 um2.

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
     - 1 x 16,384
     - 4,778
     - Sample transpose, 32 elements of 16 antennas, written in place
   * - ``u_array.u_stage.flt_r``
     - ``sq_array``
     - 2 x 8,192
     - 4,778
     - Filter transpose, and the channel delay line of the wide downlink filter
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

The whole top at D = 16 (about three million cells) does not fit one synthesis run, so
``make synth`` synthesizes and times it as a split, with the configuration and SDC of the top.
Every unit of ``sq_top`` except ``sq_array`` is one run. The array is taken as its sub-units
(``sq_array_stage``, ``sq_array_drain``, ``sq_array_coef``, ``sq_array_seq``) and one quad
(``sq_array_quad``: 64 cells with their operand registers and pre-adds), which is counted four
times in the totals. The quad reads the multiply-accumulate cell as the netlist of the
``sq_array_cell`` run, so the cell is mapped once for all 64 instances.

``sq_array`` was not run whole. The front end gives every instance its own module, so read as RTL
the 256 cells are mapped one by one. A quad read that way had mapped 36 of its 64 cells after
about 90 minutes on the shared machine, which puts the array at over ten hours. Read as the cell
netlist, the synthesis of one quad peaks at 4.1 GB, so the whole array would need about four
times that, above the memory that one run may take on the shared machine. The logic of the module
``sq_array`` itself (the tap lines of the read, landing and operand words, the read-port
multiplexers and the pass completion) is in no run.

A unit's ports carry the port delays of the top, so a path from or to a port is budgeted as if
the unit sat at the chip boundary, and no path between two runs is timed whole. The netlists have
no wire parasitics and are timed with ideal clocks. ABC buffers high-fanout nets while it maps
them, and the flow's own buffering and sizing follow only at floorplan. Cells are the instances of
the OpenROAD database, and area is its design area, including macros. Peak memory and wall time
are those of ``/usr/bin/time -v`` on the shared machine, whose load varied between runs.

.. list-table:: Slack per run in ps, WNS / TNS (``make synth``)
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Run
     - Setup at WC
     - Setup at BC
     - Hold at WC
     - Hold at BC
   * - ``sq_csr``
     - +1,414.8 / 0.0
     - +1,670.6 / 0.0
     - +49.7 / 0.0
     - +45.2 / 0.0
   * - ``sq_jobq``
     - +1,091.9 / 0.0
     - +1,514.8 / 0.0
     - +33.1 / 0.0
     - +36.4 / 0.0
   * - ``sq_dma``
     - +671.2 / 0.0
     - +886.3 / 0.0
     - +53.8 / 0.0
     - +45.2 / 0.0
   * - ``sq_hbuf``
     - +1,084.3 / 0.0
     - +1,481.7 / 0.0
     - +17.8 / 0.0
     - +3.4 / 0.0
   * - ``sq_sched``
     - +827.3 / 0.0
     - +961.7 / 0.0
     - +52.6 / 0.0
     - +36.7 / 0.0
   * - ``sq_array_stage``
     - +499.0 / 0.0
     - +801.5 / 0.0
     - +28.1 / 0.0
     - +34.5 / 0.0
   * - ``sq_array_quad``
     - +1,023.4 / 0.0
     - +1,850.9 / 0.0
     - +25.9 / 0.0
     - +33.7 / 0.0
   * - ``sq_array_drain``
     - -39.5 / -96.2
     - +980.6 / 0.0
     - +71.6 / 0.0
     - +36.7 / 0.0
   * - ``sq_array_coef``
     - +518.0 / 0.0
     - +810.7 / 0.0
     - +65.9 / 0.0
     - +50.9 / 0.0
   * - ``sq_array_seq``
     - +684.2 / 0.0
     - +1,320.9 / 0.0
     - +80.4 / 0.0
     - +45.2 / 0.0
   * - ``sq_cvt``
     - +100.9 / 0.0
     - +900.5 / 0.0
     - +5.1 / 0.0
     - -2.8 / -53.2
   * - ``sq_gj``
     - +810.9 / 0.0
     - +951.8 / 0.0
     - +28.1 / 0.0
     - +19.7 / 0.0
   * - ``sq_fpu``
     - +769.0 / 0.0
     - +932.5 / 0.0
     - +49.9 / 0.0
     - +36.7 / 0.0
   * - ``sq_post``
     - +461.1 / 0.0
     - +789.0 / 0.0
     - +25.9 / 0.0
     - -1.7 / -16.3

.. list-table:: Cells and area by unit (``make synth``)
   :header-rows: 1
   :widths: 22 8 12 12 20 26

   * - Unit
     - Copies
     - Cells
     - Area (um2)
     - Peak memory, synthesis / timing (GB)
     - Wall time, synthesis / timing (h:mm:ss)
   * - ``sq_csr``
     - 1
     - 5,248
     - 735
     - 0.3 / 0.3
     - 0:01:15 / 0:00:17
   * - ``sq_jobq``
     - 1
     - 14,437
     - 2,164
     - 0.3 / 0.4
     - 0:02:43 / 0:00:33
   * - ``sq_dma``
     - 1
     - 61,704
     - 8,769
     - 0.4 / 0.6
     - 0:09:08 / 0:00:39
   * - ``sq_hbuf``
     - 1
     - 155,141
     - 111,169
     - 0.7 / 1.0
     - 0:17:22 / 0:01:07
   * - ``sq_sched``
     - 1
     - 5,652
     - 753
     - 0.3 / 0.3
     - 0:01:52 / 0:00:17
   * - ``sq_array_stage``
     - 1
     - 440,776
     - 55,972
     - 1.8 / 2.4
     - 0:42:05 / 0:01:17
   * - ``sq_array_quad``
     - 4
     - 541,773
     - 65,791
     - 4.1 / 2.6
     - 0:07:39 / 0:01:36
   * - ``sq_array_drain``
     - 1
     - 411,287
     - 43,875
     - 1.6 / 2.4
     - 1:38:10 / 0:23:11
   * - ``sq_array_coef``
     - 1
     - 45,453
     - 6,038
     - 0.4 / 0.5
     - 0:07:07 / 0:00:22
   * - ``sq_array_seq``
     - 1
     - 4,590
     - 592
     - 0.3 / 0.3
     - 0:01:30 / 0:00:19
   * - ``sq_cvt``
     - 1
     - 65,507
     - 14,816
     - 0.4 / 0.6
     - 0:09:30 / 0:01:07
   * - ``sq_gj``
     - 1
     - 254,984
     - 40,391
     - 1.1 / 1.4
     - 0:39:32 / 0:03:25
   * - ``sq_fpu``
     - 1
     - 52,516
     - 7,076
     - 0.4 / 0.5
     - 0:17:45 / 0:00:39
   * - ``sq_post``
     - 1
     - 180,453
     - 25,398
     - 1.8 / 1.1
     - 0:49:32 / 0:02:31

The split comes to 3,864,840 cells and 580,912 um2, of which the four quads take 2,167,092 cells
and 263,164 um2. The quad's figures leave out the ``sq_array_cell`` run that it reads (8,401
cells, 1,015 um2, 0.3 GB, 4 minutes 46 seconds). The timing of ``sq_array_drain`` (411,287 cells)
took 23 minutes, against 1 minute
37 seconds for the quad at 541,773 cells. OpenSTA keeps the input delay in the tag of a path that
starts at a port, so a vertex carries one set of arrivals for every input port in its fan-in. The drain has 24,841 input
ports (the shadow accumulators of all 256 cells) in front of wide multiplexers and shifters,
against 518 for the quad, and a stack sample of the run showed every thread creating tags for
input arrivals. With the paths from ``i_shadow`` cut (a diagnostic run, which gives no figure),
the timing at WC finished in 61 seconds, so the port count is the cause. A single path-delay
exception on those ports in place of their input delays was tried and was not faster. Timing the
drain together with the quads that drive it would avoid the problem, but has not been run.

.. list-table:: Macros by unit (``make synth``)
   :header-rows: 1
   :widths: 30 10 60

   * - Macro
     - Count
     - Units
   * - ``fakeram7_64x256``
     - 56
     - ``sq_hbuf`` (56, channel and sample banks)
   * - ``fakeregfile_128x64``
     - 28
     - ``sq_hbuf`` (16, filter copies), ``sq_post`` (10, beat queue and SINR store), ``sq_cvt``
       (2, diagonal and loaded-diagonal stores)
   * - ``fakeregfile_64x64``
     - 57
     - ``sq_gj`` (32, slot banks), ``sq_cvt`` (24, Gram banks), ``sq_post`` (1, request queue)

The 141 macros take 108,350 um2. No array run contains a macro.

One run fails setup. In ``sq_array_drain`` at WC (-39.5 ps, TNS -96.2 ps) the path runs from the
port ``i_shadow`` through the row selection of a quadrant's shadow values and the 48-bit addition
of two quadrants (``cadd``, mapped as a ripple of ``MAJx2`` cells) into ``pair01_r``. The port
carries the input delay of the top (813.8 ps), whereas in the assembled design it is driven
straight from the shadow registers of the cells, but that path has not been timed. The tightest
register-to-register path of the run keeps 590.8 ps, from the beat counter (``beat_r``) through the
same selection and addition. A second attempt wrote the first quadrant sum as a Kogge-Stone
network in the RTL, with the same values and cycles. It timed worse (-86.2 ps, TNS -277.2 ps at
WC, 409,513 cells), so the plain addition was kept and the miss stands at -39.5 ps.

Every other run meets setup at both corners. The tightest of them is ``sq_cvt`` at WC
(+100.9 ps), from the row field of the port ``i_gram`` to the write address of the Gram-store
banks. The address is decoded from the port and one ``AO21x1`` drives it into 24 macro pins
(120 fF, 785 ps), because nothing sizes or buffers a net before floorplan. Outside the array the
tightest path is in the lanes of ``sq_gj`` (1,151.8 ps, multiplier partial products).

Hold before clock-tree synthesis fails at BC in ``sq_cvt`` (-2.8 ps, TNS -53.2 ps) and
``sq_post`` (-1.7 ps, TNS -16.3 ps). Every failing endpoint is an address pin of a register-file
macro driven straight from a flop, with no logic between: the tag bits of ``i_fpu_rsp`` into the
write address of the loaded-diagonal store of ``sq_cvt`` (the response register of ``sq_fpu`` in
the assembled design, modelled here by the 40 ps minimum input delay), the output register of
``u_load.u_diag_fix2f`` into the diagonal store, and the pointer registers of the request queue of
``sq_post``. The fakeregfile Liberty views ask for a flat 50 ps of hold at every corner, a flop
reaches its output after about 48 ps at BC, and both clock pins are ideal. The paths are real, but
whether they hold depends on the clock tree, and the flow repairs hold after clock-tree synthesis
by adding delay cells, which the RTL cannot express. The RTL is therefore not changed. Every other
hold slack is positive.

The synthesis of the previous ``sq_array_stage`` RTL never finished. Its runs were stopped
unfinished, one after 1 h 45 min still in Yosys's coarse passes. The operand build selected a whole bank of a staging array at every use before it indexed a row and a lane,
which elaborated into 288 bank multiplexers of 4,096 to 16,384 bits, and one CHECK pass over them
took more than 40 minutes. The stage now selects the bank and the operand lane once per row
(``gram_lane``, ``filter_lane``, ``sample_lane``) and the filter ring word once, ahead of the
per-lane loops, with the same values in the same cycle. Its synthesis then took 42 minutes, and it
met setup at both corners. The tightest path at WC (+499.0 ps) ran from the port ``i_op`` through
the operand build to ``o_col``.

Operand staging area
^^^^^^^^^^^^^^^^^^^^

In ``make synth`` the stage took 440,776 cells and 55,972 um2, which with ``sq_array_drain`` is
38 % of the area of the 256 cells. Two parts of it held more than the operand rates need, and both
were cut without changing a value or a cycle.

* Sample transpose. At D = 16 a detection plane lands two element words per cycle, and the operand
  tap frees one antenna of all 32 elements in the same cycle, which is 32 lanes either way. The two
  banks of 32 x 16 lanes therefore became one array written in place, the first bank by rows and
  the second by columns (array chapter, Mapping). This removed 16,384 flops. At D = 4 the landing
  is faster than the reads, and precoding folds read a bank several times, so D = 4 keeps two
  banks.
* Channel ring of the wide downlink filter. Every word is read exactly 16 cycles after it lands,
  so the 16 words in the port 1 half of the filter transpose became a delay line. This removed the
  ring position decode of every word and the 16-way selection of a 512-bit word at the operand
  tap.

.. list-table:: ``sq_array_stage`` at D = 16 (``make synth`` before, ``make synth-unit
   UNIT=sq_array_stage`` after)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Cells
     - 440,776
     - 338,273
   * - Area (um2)
     - 55,972
     - 42,848
   * - Setup WNS / TNS at WC (ps)
     - +499.0 / 0.0
     - +495.0 / 0.0
   * - Setup WNS / TNS at BC (ps)
     - +801.5 / 0.0
     - +799.2 / 0.0
   * - Hold WNS at WC and BC (ps)
     - +28.1, +34.5
     - +28.1, +34.5
   * - Synthesis peak memory (GB) and wall time (h:mm:ss)
     - 1.8, 0:42:05
     - 1.1, 0:51:17

The area fell by 13,124 um2 (23 %). The new netlist has 43,012 flops. The 16,384 removed flops
account for 5,972 um2, because the flow maps every staging flop to ``DFFHQx4_ASAP7_75t_R``
(0.3645 um2), and the rest is their write logic, the ring decode and the ring word selection. The
new synthesis ran on a more heavily loaded machine, so its wall time cannot be compared. The
tightest path is the same, from ``i_op`` through the operand build to ``o_row``. The tables of the
split above still give the stage before the cut.

The table below splits the new netlist. Every flop counts for its register array. A logic cell
counts as a read when it drives an output port, and then for the register arrays in its fan-in. A
cell that drives only flops counts as write logic of their array. The figures come from
``python3 scripts/area_by_construct.py`` on ``1_2_yosys.v`` of the run and the WC Liberty files of
the flow. The netlist of the RTL before the cut was not split, because its synthesis did not finish
in time.

.. list-table:: Area of ``sq_array_stage`` by part after the cut (``make synth-unit UNIT=sq_array_stage``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Area (um2)
     - Share
   * - Flops (``smp_r``, ``flt_r``, ``gram_r``, ``flt_delay_r``, ``ring_shift_r``)
     - 43,012
     - 15,678
     - 36.6 %
   * - Write logic of ``flt_r``
     - 71,571
     - 6,345
     - 14.8 %
   * - Write logic of ``smp_r``
     - 66,633
     - 6,245
     - 14.6 %
   * - Write logic of ``gram_r``
     - 24,606
     - 2,291
     - 5.3 %
   * - Reads of ``smp_r`` (sample lanes)
     - 47,316
     - 4,742
     - 11.1 %
   * - Reads of ``flt_r`` (filter lanes, channel delay line)
     - 33,173
     - 2,919
     - 6.8 %
   * - Reads of ``gram_r`` (Gram lanes)
     - 24,925
     - 2,388
     - 5.6 %
   * - Reads of ports only (coefficients, precoding filter words, controls)
     - 20,543
     - 1,597
     - 3.7 %
   * - Other reads and shared write logic
     - 6,494
     - 643
     - 1.5 %

By cell type the flops take 36.6 %, and ``AO21x1`` (13.6 %), ``OA211x2`` (9.1 %) and ``AND2x2``
(8.5 %) make up most of the selection logic. ABC adds 40,820 ``BUFx2`` (6.9 %) on nets of high
fanout.

The rest stays because the rates need it.

* The filter transpose lands one word of 16 antennas per cycle, but the operand tap frees only one
  antenna of at most eight layers, so it cannot be written in place. A detection pass that
  straddles two groups reads both ports in every cycle.
* The Gram transpose receives the first words of a plane while the previous plane is still being
  reduced (``GRAM_LEAD``), so one bank is not enough.
* Detection uses one antenna of 32 elements and of 16 filter rows in every cycle, so there is one
  lane select per element and per filter row, and none is repeated per quadrant.
* ASAP7 has no flop with an enable, so every staging flop carries its own hold multiplexer. A flop
  with two landing sources (the two orientations of the sample transpose, the detection word and
  the channel word of the filter transpose) carries a second one. This write logic is now the
  largest part after the flops and was not reduced.

The values and cycles were checked by the suites ``array4``, ``array``, ``sched_dl``, ``tb4`` and
``tb`` of ``make test``, which all pass with the reference job still at 101,423 cycles and the
largest downlink job at 165,061 (JOB_CYCLES, seed 1). In simulation the assertion
``sample_lane_in_place`` compares every used sample lane with a two-bank copy.

Layout at D = 4
^^^^^^^^^^^^^^^

``make -f syn/Makefile pnr`` did not get past synthesis. After Yosys's own passes (about 40
minutes), ABC had been mapping 790,551 generic gates for 82 minutes when the run was stopped,
because placing a block of this size was expected to exceed the 24 GB of the machine. There is no
floorplan, placement, route or layout check, and the timing and check stages of ``pnr`` (``sta.tcl``
on the routed database and ``report.sh pnr``) have never run.

Known limitations
-----------------

* The whole top at D = 16 does not fit one synthesis run, so no path between two runs of the split
  is timed, and the logic of the module ``sq_array`` itself is in no run.
* With ``--no-implicit-memories`` the memory limit of the flow no longer catches a large register
  array outside the wrappers. Such an array shows up as flops in the unit's area instead.
* Even at D = 4 the block is far beyond the 40,000 cells at which layout must go unit by unit, so
  ``make pnr`` at D = 4 is not expected to finish in about an hour. The unit split for layout is
  not defined yet.
* Timing of a synthesized netlist has no wires and ideal clocks, and its high-fanout nets carry
  only the buffers that ABC inserts, so a net into many macro pins can carry a slew of over a
  nanosecond.
* The fakeregfile Liberty files have one typical characterisation (25 C), which is used at both
  corners. The fake macros' timing is not physical.
* The repository has no simulation models of the macros, which the gate-level test of a netlist
  needs. The platform's fakeregfile Verilog models have one address port and do not match their
  LEF and Liberty views.
* The read-hold registers add about 19,600 flops over the 141 macros.
* The macro branch of the wrappers has been checked only by a throw-away testbench (random traffic
  against a reference model, with behavioural stand-ins for the macros) covering one-macro,
  side-by-side and stacked tilings.
* The port delays (30 % of the period maximum, 40 ps and 0 ps minimum) are assumptions, since no
  SoC budget has been given.
