Implementation
==============

The adapter is implemented with the stock OpenROAD flow scripts (ORFS, found
through ``FLOW_HOME``) on the ASAP7 PDK. One configuration, ``syn/config.mk``,
and one constraint file, ``syn/constraints.sdc``, serve the full top and every
unit. The module to build is chosen with ``UNIT`` (``lbn_d2d`` by default), and
each run gets its own result folder under the build directory.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Steps
     - Reports
   * - ``make synth [UNIT=<module>]``
     - ORFS ``synth`` (Yosys with the slang frontend), then
       ``syn/report_timing.tcl`` on the synthesized netlist
     - ``build/syn/reports/asap7/<module>/base/lbn_timing_1_synth.rpt`` and
       ``lbn_paths_1_synth.rpt``
   * - ``make pnr UNIT=<module>``
     - ORFS from synthesis to ``finish`` (floorplan, macro placement, placement,
       clock tree, routing), then ``syn/report_timing.tcl`` on the routed design
     - ``build/pnr/reports/asap7/<module>/base/lbn_timing_6_final.rpt`` and the
       ORFS reports of each step

The full-size top is far above 40,000 cells, so ``make pnr`` takes one unit at
a time and refuses ``lbn_d2d``. Both targets run outside CI. The full ORFS output goes to
``build/<syn|pnr>/<module>.log``, and the target prints the timing summary:
the cell count, the macro count per macro type, and the worst setup and hold
slack per clock and corner. Internal paths (register or macro to register or
macro), port paths and, in a run with more than one clock, crossing paths are
given on separate lines, because port and crossing paths carry the budgets
and bounds of the constraints below. The path report lists the ten worst
setup paths of each group at the slow corner with fanout, load and slew. It
then lists, for each group, the worst setup path of each pair of top-level
start and end instances among the group's 2,000 worst endpoints, because the
ten worst endpoints usually belong to one bus.

``NUM_CORES`` defaults to the ``nproc`` count and can be lowered on the command
line on a shared machine (``make pnr UNIT=lbn_link_tx NUM_CORES=2``).

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``DESIGN_NAME``
     - ``$(UNIT)``
     - one configuration for the top and each unit
   * - ``VERILOG_FILES``
     - the files of ``rtl/lbn_d2d.f``
     - slang elaborates only the module named as top, so the full list serves
       every unit
   * - ``VERILOG_DEFINES``
     - ``-D LBN_RAM_MACROS``
     - selects the macro tiling in the RAM wrappers
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same SystemVerilog frontend as ``make elab``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - ORFS maps with ABC itself after the generic synthesis
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - ABC maps each module above the platform keep size on its own instead
       of the flat top in one run
   * - ``ABC_AREA``
     - 1 for ``lbn_d2d`` and ``lbn_cpl_tracker``, 0 for every other unit
     - the speed script keeps the full top in ABC for hours (see Run time of
       the full top)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192
     - the flit FIFOs (6,144 bits) and the packer beat buffer (4,104 bits) are
       shallow flop arrays by choice
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are left to ABC
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64``, ``fakeram7_256x256``
     - the two macros of the RAM wrappers
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - optimization at the slow corner, sign-off at both
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's NLDM cell libraries plus the macro libraries
     - the macro libraries have one corner and are used for both
   * - ``MACRO_PLACE_HALO``
     - 2 2 (um)
     - the tiles are small, and the default halo wastes most of the core
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.60
     - starting values for unit layouts, which can be overridden per run
   * - ``TMPDIR``
     - ``/tmp``
     - ABC hangs when ``TERM`` is unset and the temporary path is long

Constraints
-----------

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Port on the top
     - Period (ps)
   * - ``clk_core``
     - ``clk_core``
     - 1875
   * - ``clk_tx``
     - ``clk_tx``
     - 2000
   * - ``clk_rx``
     - ``clk_rx``
     - 2000

The three clocks are asynchronous to each other. Every crossing between them
goes through an ``lbn_`` synchronizer or flit FIFO, and every path from one
clock to another has a maximum delay of the shorter of the two periods (1,875
ps between ``clk_core`` and a word clock, 2,000 ps between the word clocks),
counted from the launching flop's clock pin, and no hold check. The bound
keeps the bits of a gray pointer within one period of the faster clock of each
other at the synchronizer, and the flit storage of a FIFO settled before the
second read edge after its pointer, where the read side first uses it. The
timing report gives the worst crossing per capture clock and corner on a line
of its own, and ``syn/pnr_report.py`` fails a layout whose crossing slack is
negative or missing.

Every clock has a setup uncertainty of 50 ps and a hold uncertainty of 15 ps,
for source jitter and, before the clock tree, its skew.

In a unit run the unit's clock port is given the clock of the domain that the
top connects it to. ``lbn_phy_tx`` runs on ``clk_tx``. ``lbn_phy_rx`` and
``lbn_lane_align`` run on ``clk_rx``. ``lbn_flit_fifo`` and
``lbn_sync_handshake`` are timed as the transmit crossing, with the write or
source side on ``clk_core`` and the read or destination side on ``clk_tx``.
Both clock ports of ``lbn_ram_1r1w`` are given ``clk_core``. Every other unit
runs on ``clk_core``.

Every input and output port has a maximum and a minimum delay relative to the
clock of its domain, taken from the port budgets of the interface
specification (Clocks and resets, Port timing). On the top, ports named
``phy_tx_*`` belong to ``clk_tx``, ports named ``phy_rx_*`` belong to
``clk_rx``, and all other ports belong to ``clk_core``. In a two-clock unit,
ports named ``rd_*`` or ``dst_*`` belong to the second clock.

.. list-table:: Port delays (ps)
   :header-rows: 1

   * - Domain
     - Input max
     - Input min
     - Output max
     - Output min
   * - ``clk_core``
     - 560
     - 40
     - 560
     - -20
   * - ``clk_tx``
     - 600
     - 40
     - 400
     - -20
   * - ``clk_rx``
     - 500
     - 40
     - 600
     - -20

The maximum delays give the block on the far side of a core port 30% of the
cycle, which covers a host controller or APB master that launches from a flop
and decodes a little before the boundary. The PHY values cover the PHY's
clock-to-output and setup and the route to the PHY edge. The minimum input
delay is a flop clock-to-output with no wire credited. The minimum output
delay of -20 ps is a receiver hold time of about 20 ps. Every input except
the clocks is driven by a ``BUFx2_ASAP7_75t_R`` and every output drives 4 fF,
a few cell inputs and a short wire, so port transitions are not ideal.

The reset inputs ``rst_core_n``, ``rst_tx_n`` and ``rst_rx_n`` (and
``rst_n_in`` of ``lbn_rst_sync`` in its own run) have a false path. They are
asserted asynchronously and are released into each domain only through
``lbn_rst_sync``. Besides these and the crossing bounds, no timing exception
is used.

Recovery and removal checks are disabled in the post-synthesis report, because
the reset nets are not buffered before placement. Hold slack after synthesis is
reported for completeness only. It is measured with ideal clocks and before
hold repair, so only the routed figures count.

RAM macro mapping
-----------------

``lbn_ram_1r1w`` and ``lbn_ram_1rw`` keep their behavioral arrays unless
``LBN_RAM_MACROS`` is defined. The flow defines it, and no simulation, lint or
elaboration build does. The wrappers do not test ``SYNTHESIS``, because Yosys
defines it for every read and ``make elab`` would then need the macros.

With ``LBN_RAM_MACROS`` set, an array of more than 4,096 bits is built from
tiles. A smaller array stays in flops, because it would use less than half of
one tile.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Tile
     - Tile shape
     - Ports
   * - ``lbn_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128 words of 64 bits
     - write and read on separate clocks, bit write mask
   * - ``lbn_ram_1rw``
     - ``fakeram7_256x256``
     - 256 words of 256 bits
     - one port, no write mask

The array is cut into rows of one tile depth and columns of one tile width.
The low address bits address every tile of the selected row, and the upper
bits select the row through its enable (``wen_in`` and ``ren_in``, or
``ce_in``). The last column is padded with zero data and, in a 1R1W wrapper, a
zero mask. The row of a read is registered with the read, and the output
multiplexer selects that row's tile outputs in the next cycle. A depth that is
not a multiple of the tile depth leaves the upper words of the last row unused.

The macros have no simulation models in the PDK. The project's models are
``dv/macro/fakeregfile_128x64.sv`` and ``dv/macro/fakeram7_256x256.sv``. They
write on the clock edge, read the old word when a read and a write of the same
address meet, and drive X on the read data after any cycle without a read
(after a write, for the single-port macro). The wrappers therefore keep the
last word read in a hold register and select it when no read was made in the
previous cycle, which gives exactly the held ``rd_data`` of the behavioral
array. The hold register costs one flop per data bit of each tiled wrapper.

The mapping is checked in simulation by two builds:

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Shapes
   * - ``lbn_ram_macro_tb``
     - ``make test`` (its file list sets ``LBN_RAM_MACROS``)
     - 1R1W 640 x 192, 256 x 128 (separate clocks), 512 x 9, 128 x 64,
       100 x 80 (separate clocks), 1RW 256 x 512, 512 x 300, 64 x 100
   * - ``lbn_wrappers_tb``
     - the standard unit test command with ``+define+LBN_RAM_MACROS`` and the
       two macro models added
     - 1R1W 128 x 64 and 80 x 24 (flops), 1RW 256 x 512

``lbn_ram_macro_tb`` compares every read with a model of the wrapper, checks
that ``rd_data`` holds on every cycle without a read, and checks that the
tile path is the one built.

Results
-------

All figures below were measured with ``make synth`` (``UNIT=<module>`` for a
unit) on the RTL in the working tree at the time of each run. Each table says
whether its run was made on the sources of this landing or of an earlier one.
The figures are post-synthesis, with ideal clocks and no wire load. Slack is in ps at the slow
(WC) and fast (BC) corners. "Internal" is the worst path between registers or
macros, and "port" the worst path that starts or ends at a port and so carries
a port budget.

Full top
~~~~~~~~

``make synth`` on ``lbn_d2d`` ran on the RTL of this landing (local completion
queues, read spare, Cpl ring minimum, free after the abort take) on 24
December 2026 from 02:43 to 04:03 UTC, 80 minutes beside the ``.ci/run``
before landing. A run at the start of that work, on the local completion
queues alone, took 50 minutes and gave -226.6 ps WC internal (same tracker
path), -21.9 ps WC port, 1,488,092 cells and 322,298 um2.

.. list-table:: Full top after synthesis (``make synth``, this landing)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,533,555
   * - ``fakeregfile_128x64`` macros
     - 456
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 328,072 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, this landing)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - WC crossing
     - BC internal
     - BC port
     - BC crossing
   * - ``clk_core``
     - -180.0
     - -117.0
     - 1101.0
     - 862.3
     - 594.2
     - 1500.9
   * - ``clk_tx``
     - 968.5
     - 1431.9
     - 1192.9
     - 1482.6
     - 1498.2
     - 1548.9
   * - ``clk_rx``
     - 729.3
     - 1414.8
     - 1691.1
     - 1359.7
     - 1434.4
     - 1791.9

``clk_core`` misses at WC on the same tracker path as every run (stage-1
entry index ``p1_idx_q`` of tracker host 0 into its reservation totals) and
at the port from ``psel`` into the host event counters. The 160 macros more
than the previous landing come from the RAMs of the local completion queues.
Every crossing meets its bound, and the worst BC hold slack is -16.3 ps on the
ingress header tile write data, as before.

Full top, previous landing before its hot reset tail repair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``lbn_d2d`` ran on the previous landing's sources with the far-loss
window, the port path changes of the egress and the register file and the
host state checker additions, before the hot reset tail repair of the ingress
(design review, H46), which was merged after the run started and was not
synthesized. It ran on 23 December 2026 from 07:49 to 08:46 UTC, 57 minutes
beside the test run before landing and three test builds (load average 13 to
32). Yosys took 51 minutes (1,994 s of CPU) and the run peaked at 5.5 GB.

.. list-table:: Full top after synthesis (``make synth``, previous landing)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,408,404
   * - ``fakeregfile_128x64`` macros
     - 296
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 268,451 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, previous landing)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - WC crossing
     - BC internal
     - BC port
     - BC crossing
   * - ``clk_core``
     - -189.9
     - -63.7
     - 1101.0
     - 860.9
     - 622.9
     - 1500.9
   * - ``clk_tx``
     - 979.4
     - 1431.9
     - 1207.6
     - 1486.4
     - 1498.2
     - 1555.3
   * - ``clk_rx``
     - 841.0
     - 1414.8
     - 1691.1
     - 1417.8
     - 1434.4
     - 1791.9

``clk_core`` misses at WC by
189.9 ps between registers on the same tracker path (stage-1 entry index
``p1_idx_q`` of tracker host 1 into its free list's RAM count). The register
file's address register removed the ``paddr`` path, and the worst port path
now runs from ``psel`` through the access grant and decode into the host event
counters (-63.7 ps), as the unit run of the port path change pointed to. No
ingress setup path is among the worst paths that the report lists. Every crossing
meets its bound. The worst BC hold slack is again -16.3 ps on the ingress
header tile write data.

Full top, previous landing's final sources
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``lbn_d2d`` ran at the start of this landing's work on the
final sources of the previous landing (its quiesce answer round, flit FIFO
pointer hold and egress local entry included), with the sign-off constraints
of Constraints. It ran on 23 December 2026 from 05:15 to 06:00 UTC, 44.5
minutes beside up to eight test builds at a load average of 16 to 24. Yosys
took 39 minutes (2,275 s of CPU) and the run peaked at 5.5 GB. The run of the
far-loss window and the port path changes is described under Full top.

.. list-table:: Full top after synthesis (``make synth``, previous landing's final sources)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,401,108
   * - ``fakeregfile_128x64`` macros
     - 296
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 267,738 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, previous landing's final sources)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - WC crossing
     - BC internal
     - BC port
     - BC crossing
   * - ``clk_core``
     - -183.1
     - -19.1
     - 1101.0
     - 865.8
     - 644.0
     - 1500.9
   * - ``clk_tx``
     - 979.4
     - 1431.9
     - 1208.9
     - 1486.4
     - 1498.2
     - 1556.1
   * - ``clk_rx``
     - 685.6
     - 1414.8
     - 1691.1
     - 1343.4
     - 1434.4
     - 1791.9

``clk_core`` misses at WC by 183.1 ps between registers on the tracker path
of the runs before: the stage-1 entry index ``p1_idx_q`` of tracker host 2
now ends in the free list's read pointer (``u_free_list.rd_ptr_q``) rather
than the reservation totals. The worst port path runs from ``paddr`` into the
host event counters of the register file (-19.1 ps, five endpoints below
zero). The path from ``host_hot_reset`` into the egress Cpl queue of the run
below no longer appears, because the egress local entry change removed the
RO and IDO marks from that queue's pick. Every crossing meets its bound. The
worst BC hold slack is -16.3 ps on the ingress header tile write data, left
to hold repair after clock tree synthesis.

Port paths of the egress and the register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress now gates its class pick with the header handshake last, and its
order queues add the popped head after the release, so the host status that
reaches ``host_egr_hdr_ready`` meets the queue counters through one select.
The register file takes the APB address from a register loaded while ``psel``
is high (the setup phase), so ``paddr`` ends in that register alone. The unit
runs below were made on the sources of that change (``make synth
UNIT=lbn_egress`` before and after, ``make synth UNIT=lbn_regs`` after), with
the unit port budgets.

.. list-table:: Unit timing around the port path change, WC setup slack in ps
   :header-rows: 1

   * - Unit and path
     - Before
     - After
   * - ``lbn_egress``, worst from ``host_egr_hdr_ready``
     - 169.6
     - 532.8
   * - ``lbn_egress``, ``host_egr_hdr_ready`` to ``out_slots_q``
     - 169.6
     - 732.3
   * - ``lbn_egress``, internal
     - 167.7
     - 247.7
   * - ``lbn_egress``, worst port path (from ``dfr_eg_*``)
     - -331.7
     - -246.4
   * - ``lbn_egress``, cells
     - 63,531
     - 62,709
   * - ``lbn_regs``, from ``paddr`` (to ``apb_addr_q`` only)
     - not run
     - 1195.1
   * - ``lbn_regs``, worst port path (``psel`` to ``host_count``)
     - not run
     - 157.1
   * - ``lbn_regs``, internal
     - not run
     - 640.0

``psel`` and ``penable`` still pass through the access grant, the decode and
the write strobes into the host event counters, and ``pwdata``, ``pstrb``
and ``pwrite`` are not registered, so the full top can still fail at those
ports.

Full top, previous landing before its last merges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``lbn_d2d`` ran on the RTL of the previous landing before its last
merges: the host-down, packer, management, egress, log, counter, training-word
and flit FIFO repairs were in, the quiesce answer round, the flit FIFO pointer
hold and the egress local entry without RO and IDO marks were not. It was the
first full run with the sign-off constraints of Constraints (crossing bounds,
clock uncertainty, port drive and load). It ran on 23 December 2026 from 03:06
to about 03:52 UTC beside the top-level test builds. Yosys took 42 minutes
(1,966 s of CPU) and the run peaked at 5.5 GB.

.. list-table:: Full top after synthesis (``make synth``, previous landing before its last merges)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,400,435
   * - ``fakeregfile_128x64`` macros
     - 296
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 267,700 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, previous landing before its last merges)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - WC crossing
     - BC internal
     - BC port
     - BC crossing
   * - ``clk_core``
     - -154.8
     - -97.0
     - 1101.0
     - 874.3
     - 612.0
     - 1500.9
   * - ``clk_tx``
     - 979.4
     - 1431.9
     - 1208.9
     - 1486.4
     - 1498.2
     - 1556.1
   * - ``clk_rx``
     - 753.3
     - 1414.8
     - 1691.1
     - 1376.7
     - 1434.4
     - 1791.9

``clk_core`` misses at WC by 154.8 ps between registers on the same tracker
path as before (stage-1 entry index ``p1_idx_q`` of a tracker host into its
reservation totals), which now carries the 50 ps setup uncertainty. The
worst port paths run from ``host_hot_reset`` into the egress Cpl queue's
``out_slots_q`` (-97.0 ps on hosts 1 and 2, -55.3 ps on host 0), now that the
input is driven by a BUFx2, and from ``paddr`` into the host event counters of
the register file (-49.1 ps). Every crossing meets its bound. The worst BC
hold slack is -16.3 ps on the ingress header tile write data and is left to
hold repair after clock tree synthesis. Failing endpoints were not counted.

Full top, sources two landings back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran again at the start of the previous landing's work on the
sources of the landing before it, with its egress change for local completions beside a
paused TLP and the constraints of that landing (no crossing bounds, no
uncertainty, ideal ports). It took 28 minutes on the idle machine and gave
1,402,277 cells and 267,976 um2, ``clk_core`` -69.3 ps internal on the same
tracker path and -12.8 ps at the ports (``paddr`` into the host event
counters, which met by 30.1 ps in the run below), BC hold -1.3 ps, and both
word clocks met.

The run below, on those sources less that egress change, is kept for
comparison.

``make synth`` on ``lbn_d2d`` (``NUM_CORES=4``) ran on the RTL of that
landing without the egress change for local completions beside a paused TLP
(design review rows M6 to M8), which was merged after the run started. It held
the registered ingress partition apply, the tracker's grant register and the
egress pick from registered arrival flags, and the abort queues and held
link-up credits of the previous landing. It ran on 22 December 2026 from
04:15 to 05:43 UTC, 88 minutes, beside a layout run and up to eight test
builds (load average 13 to 24). Yosys took 82 minutes (3,980 s of CPU) and
the run peaked at 6.5 GB. The synthesis check reported no problem.

.. list-table:: Full top after synthesis (``make synth``, previous landing)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,397,878
   * - ``fakeregfile_128x64`` macros
     - 296 (the abort queues add 48)
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 267,324 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, previous landing)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``clk_core``
     - -69.3
     - 30.1
     - 938.6
     - 693.0
   * - ``clk_tx``
     - 1064.2
     - 1502.0
     - 1549.8
     - 1555.3
   * - ``clk_rx``
     - 817.7
     - 1470.0
     - 1432.4
     - 1485.9

``clk_core`` misses at WC by 69.3 ps between registers (it was 357.8 ps two
landings back). The ten worst paths all start at the stage-1 entry index
of a tracker host (``u_cpl_tracker/g_host[*].u_host/p1_idx_q``) and end in
the host's reservation totals (``resv_total_slots_q``, ``resv_total_hdr_q``,
-69.3 to -56.1 ps) and the free list's read pointer and RAM count
(``u_free_list.rd_ptr_q``, ``ram_count_q``, -62.6 to -49.3 ps). The worst has
54 cells: the index decode and the entry state read of stage 1 decide the
entry's release, which feeds the totals and the free-list push in the same
cycle. The ingress apply, the arbiter grant and the egress pick paths of the
previous run no longer appear among the worst paths, and the ports and both
word clocks meet. The worst BC hold slack is -1.3 ps on the ingress header
tile write data, as before, and is left to hold repair after clock tree
synthesis. ``find_timing_paths`` in OpenROAD, one path per endpoint, counts 65
failing endpoints (3,130 in the run three landings back), every one of them reached
from ``p1_idx_q``: 18 in ``resv_total_slots_q``, 15 in ``resv_total_hdr_q``,
17 in the free list's RAM count, 10 in its read pointer, 4 at its RAM tile and
one in its ``fresh_q`` flags.

Full top, three landings back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``lbn_d2d`` ran on the sources of the landing before, which
hold the core-clock changes (registered grant loop, receive pipeline and host
status registers) but not the tracker's abort queues or the held link-up
credits of the previous landing. It ran on 21 and 22 December 2026 from 22:37 to 01:01
UTC, 146 minutes, with eight builds beside it for most of the time (load
average 30 to 50). Yosys took 137 minutes (4,097 s of CPU, of which ABC used
2,531 s) and peaked at 5.3 GB.

.. list-table:: Full top after synthesis (``make synth``, sources of the landing before)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,327,859
   * - ``fakeregfile_128x64`` macros
     - 248
   * - ``fakeram7_256x256`` macros
     - 2
   * - Area, total
     - 244,862 um2

.. list-table:: Post-synthesis slack of the full top in ps (``make synth``, sources of the landing before)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``clk_core``
     - -357.8
     - 12.7
     - 802.4
     - 684.0
   * - ``clk_tx``
     - 1076.3
     - 1502.0
     - 1549.7
     - 1555.3
   * - ``clk_rx``
     - 773.2
     - 1470.0
     - 1409.5
     - 1485.9

``clk_core`` still misses at WC, by 357.8 ps between registers, with 3,130
failing endpoints (counted with ``find_timing_paths`` in OpenROAD, one path
per endpoint), against 966.2 ps and 15,061 before the core-clock changes. The
ports now meet. The grant loop is gone from the failing paths. The worst BC
hold slack is -1.3 ps, on the same ingress header tile write data as before,
and is left to hold repair after clock tree synthesis.

.. list-table:: Worst setup path per pair of instances at WC, ``clk_core`` (``make synth``, sources of the landing before)
   :header-rows: 1

   * - Start
     - End
     - Slack
   * - ``u_host_state/g_host[*].reinit_q``
     - ``g_host[*].u_ing_store/g_ido.pending_q``, through ``u_regs`` and the
       ingress partition apply
     - -357.8 to -316.0
   * - ``u_arbiter/arb_pk_entry``
     - ``u_cpl_tracker/g_host[0].u_host/resv_total_slots_q``
     - -219.9
   * - ``g_host[*].u_egress/u_track/head_start``
     - ``u_store.u_core/g_queue[2].u_queue/data_used_q``
     - -111.8 to -29.5
   * - ``u_deframer/dfr_eg_data_class``
     - ``g_host[*].u_egress`` queue ``data_used_q``
     - -12.4
   * - port ``host_hot_reset``
     - egress queue ``data_used_q`` and ``out_slots_q``
     - 12.7 to 64.4

The worst path has 49 cells. The host state's re-initialization flag passes
the register file's ring selection into the ingress, whose partition apply
and load ring drive the class queues of the store, and the ID-based ordering
table takes the queue outputs in the same cycle.

Full top before the core-clock changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``lbn_d2d`` ran on the sources of an earlier landing, before
the core-clock changes, on
21 December 2026 from 11:43 to 13:19 UTC, 96 minutes on the shared machine,
whose load average stayed between 12 and 19 on its 8 cores. Yosys took
90 minutes (3,975 s of CPU, of which ABC used 2,502 s), the conversion to
OpenROAD two minutes and the timing report three minutes. The synthesis check
reported no problem.

.. list-table:: Full top after synthesis (``make synth``, earlier landing)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 1,084,633
   * - ``fakeregfile_128x64`` macros
     - 248
   * - ``fakeram7_256x256`` macros
     - 2
   * - Flops
     - 137,517
   * - Area, standard cells
     - 141,910 um2, of which 50,694 um2 in sequential cells
   * - Area, macros
     - 73,750 um2
   * - Area, total
     - 215,660 um2

.. list-table:: Post-synthesis slack of the full top (``make synth``, earlier landing)
   :header-rows: 1

   * - Clock
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``clk_core``
     - -966.2
     - -123.9
     - 511.2
     - 619.6
   * - ``clk_tx``
     - 1075.8
     - 1502.0
     - 1549.8
     - 1555.3
   * - ``clk_rx``
     - 811.9
     - 1470.0
     - 1432.5
     - 1485.9

``clk_core`` misses its period at WC by 966.2 ps between registers and by
123.9 ps from a port. Both word clocks meet at both corners. The worst hold
slack is -1.3 ps at BC, from the ingress header output to the write data of
its header tile, and is left to hold repair after clock tree synthesis.

.. list-table:: Worst setup path per pair of instances at WC (``make synth``, earlier landing)
   :header-rows: 1

   * - Clock
     - Start
     - End
     - Slack
   * - ``clk_core``
     - ``g_host[3].u_ing_store/posted_committed_q[0]``
     - ``g_host[3].u_ing_store/g_ido.pending_q[47]``
     - -966.2
   * - ``clk_core``
     - ``g_host[3].u_ing_store/posted_committed_q[0]``
     - ``g_ido.pending_q`` of the stores of hosts 0 to 2
     - -900.9 to -906.9
   * - ``clk_core``
     - port ``host_link_up[0]``
     - ``g_host[0].u_ing_store/g_ido.pending_q[99]``
     - -123.9
   * - ``clk_core``
     - port ``host_link_up`` of hosts 1 to 3
     - ``g_ido.pending_q`` of their ingress stores
     - -81.8 to -84.5
   * - ``clk_core``
     - port ``host_hot_reset[1]``
     - ``g_host[1].u_egress/u_store.u_core/g_queue[1].u_queue/data_used_q[8]``
     - -7.4
   * - ``clk_core``
     - port ``host_link_up[2]`` and ``host_hot_reset`` of hosts 0 and 3
     - ``data_used_q`` of an egress class queue
     - 3.2 to 64.1
   * - ``clk_tx``
     - ``u_phy_tx/flit_word_q[0]``
     - ``u_phy_tx/phy_tx_data[534]``
     - 1075.8
   * - ``clk_rx``
     - ``u_phy_rx/ctrl_map_q[7]``
     - ``u_phy_rx/u_watch/marker_b_hist_q[0]``
     - 811.9

The failing ``clk_core`` endpoints of the full top were counted on the same
netlist with ``find_timing_paths`` in OpenROAD, one path per endpoint and
recovery checks left out as in the report. 15,061 endpoints fail at WC. They
fall into these groups.

.. list-table:: Failing setup endpoints of the full top at WC, ``clk_core`` (netlist of ``make synth``, earlier landing)
   :header-rows: 1

   * - From
     - To
     - Endpoints
     - Worst slack
     - Depth (cells)
   * - ``g_host[*].u_ing_store`` (``posted_committed_q``)
     - the class queues of the same stores
     - 10,363
     - -728.1
     - 66
   * - ``g_host[*].u_ing_store`` (``posted_committed_q``)
     - ``g_ido.pending_q`` of the ingress stores
     - 640
     - -966.2
     - 72
   * - ``g_host[*].u_ing_store`` (``posted_committed_q``)
     - other store registers (stamps, open TLP flags) and the ingress
       discard credit
     - 100
     - -600.5
     - 53 to 60
   * - ``g_host[*].u_ing_store`` (``posted_committed_q``)
     - ``u_arbiter`` (deficits, pointers, grant and packer outputs)
     - 318
     - -131.1
     - 47 to 52
   * - ``u_deframer`` (``active_q``)
     - ``u_cpl_tracker/g_host[*].u_host``
     - 2,036
     - -300.0
     - 38
   * - ``g_host[*].u_egress/u_store.u_core``
     - the egress store and the egress credit and reader registers
     - 1,486
     - -304.7
     - 39 to 53
   * - ``u_arbiter`` (``arb_trk_discard_idx``)
     - ``u_cpl_tracker/g_host[*].u_host``
     - 113
     - -149.6
     - 42
   * - ``g_host[*].u_egress`` (``wr_data_class_q``)
     - ``void_slots_q`` and the egress store
     - 5
     - -90.1
     - 45 to 49

``clk_tx`` and ``clk_rx`` have no failing data endpoint.

The 2,000 worst ``clk_core`` endpoints all end in the four ingress stores,
and the worst of each pair ends in the ID-based ordering table
(``g_ido.pending_q``). The worst path has 72 cells in one cycle. The ordering check of a class queue in one
host's ingress store (the posted stamp against ``posted_committed_q``) makes
its head eligible, the arbiter's class and host round robin turns the
eligible heads of all four hosts into ``arb_st_pop``, and the pop updates the
pending table of each store in the same cycle. Because the host round robin
joins the four stores, a head of host 3 reaches the tables of hosts 0 to 2.
In the unit runs this loop was cut at the ports of ``lbn_arbiter`` and
``lbn_tlp_store``. The port paths start at ``host_link_up`` and
``host_hot_reset``, which reach the store flush and the egress queue counters
without a register. The egress paths that fail in the unit run fail in
the full top as well, from the stamp count of the store (``posted_committed_q``)
and from the void count. The deframer's stage-0 parse and the arbiter's
discard index reach the tracker hosts' per-entry state in the same cycle.

The RAM wrappers put every array above 4,096 bits into tiles. This run built
the same 248 and 2 tiles as the earlier landing. The arrays below became
macros, and every other array (the flit FIFOs, the packer and
link-layer beat FIFOs and the small queues) stays in flops.

.. list-table:: Arrays built from macros in the full top (``make synth``)
   :header-rows: 1

   * - Array
     - Instances
     - Shape (words x bits)
     - Tiles each
     - Tiles in all
   * - egress store header RAM (``u_hdr_ram``)
     - 4
     - 640 x 184
     - 15
     - 60
   * - egress store data banks (``u_data_ram``)
     - 16
     - 256 x 128
     - 4
     - 64
   * - ingress store header RAM
     - 4
     - 128 x 184
     - 3
     - 12
   * - ingress store data banks
     - 16
     - 128 x 128
     - 2
     - 32
   * - tracker static, grant, dynamic and scan RAMs
     - 16
     - 512 x 52, 512 x 21, 512 x 34, 512 x 18
     - 4
     - 64
   * - tracker free list
     - 4
     - 512 x 9
     - 4
     - 16
   * - replay buffer (``fakeram7_256x256``)
     - 1
     - 256 x 512
     - 2
     - 2

The tracker RAMs are 512 words deep, so each takes four tiles however narrow
it is. The free list uses 9 of the 64 bits of its tiles.

.. list-table:: Largest modules of the full top, earlier landing (``make synth``)
   :header-rows: 1

   * - Module
     - Instances
     - Cells in all
     - What dominates
   * - ``lbn_trk_host``
     - 4
     - 147,915
     - the state, pending, doomed and stale flops of 512 entries, their
       index decodes and 512-to-1 reads
   * - ``lbn_order_queue``
     - 24
     - 85,504
     - the two-entry head prefetch of 184-bit header entries and the
       ordering check of each class queue
   * - ``lbn_sync_fifo``
     - 6
     - 74,356
     - the packer output FIFO and the link-layer beat FIFO (8 beats of 512
       bits, 18,100 cells each) and the four egress beat FIFOs (9,534 each)
   * - ``lbn_flit_fifo``
     - 2
     - 68,039
     - 6,144 storage flops each and the read multiplexer of the 512-bit beat
   * - ``lbn_tlp_store``
     - 8
     - 66,212
     - the ordering state of each store (posted stamps and the ID-based
       ordering pending table) and the header RAM arbitration
   * - ``lbn_ram_1r1w``
     - 60
     - 39,264
     - the read select and hold register of the tiled wrappers

Run time of the full top
~~~~~~~~~~~~~~~~~~~~~~~~

ABC maps the kept modules one after another in a single process, so the run
time of the full top is the sum over its kept modules (170 on this landing).
On this landing the full top took 96 minutes, above the hour, with 2,502 s of
CPU in ABC against 1,287 s on the earlier landing. The four tracker hosts,
mapped last, took about 20 minutes of it. With the speed script,
``make synth UNIT=lbn_trk_host`` spent 502 s of CPU in ABC for one host, most
of it in the choice computation that the script repeats six times, and took
25 minutes on the shared machine. The top holds four hosts.

The choice computation is slow because of the per-entry state of
``lbn_trk_host``. Each of the 512 entries has its own flops, written under a
decode of one of four 9-bit indices (``p1_idx_q``, ``grant_idx``,
``alloc_idx`` and ``s1_ptr_q``). Such decoded signals are zero in almost every
random simulation pattern, so ABC has to separate them with SAT calls. The
area script computes choices once and then maps with ``map``. It is used for
``lbn_cpl_tracker`` and the full top, which hold four hosts each, and with it
the four hosts took about 11 minutes of the full-top run of the earlier
landing.

The area script costs timing. In the full top of the earlier landing the
egress ordering path
(``posted_committed_q`` to ``unread_q`` of a queue) keeps 31.5 ps, while the
same unit mapped with the speed script kept 269 ps from ``posted_popped_q`` to
``unread_q``. Within one host of the tracker the worst internal path keeps
132.5 ps with the area script (``make synth UNIT=lbn_cpl_tracker``, from
``p1_idx_q`` to ``p1_dyn_fwd_data_q``) against 203 ps with the speed script
(``make synth UNIT=lbn_trk_host``). Every other unit keeps the speed script.

``make synth UNIT=lbn_cpl_tracker`` took 34 minutes on the shared machine,
with 876 s of CPU in Yosys. The unit is 40,680 um2, of which 22,015 um2 are
its 80 tiles.

The tracker registers the arbiter's grant before its hosts apply it, because in
the full top the grant index left the arbiter's packer entry register through
about 450 ps of fanout buffering and then ran through the grant decode, the
512-to-1 state read and the reservation counters (-219.9 ps). ``make synth
UNIT=lbn_cpl_tracker`` was run on the sources with the register, with
``NUM_CORES=2`` at a load average of about 21, and took 86 minutes. The unit
has 629,625 cells and 128 macros. On its netlist the paths that start at the
grant register keep 210.7 ps of setup at WC (``arb_grant_idx_q`` to a host's
free-list count) and 7.8 ps of hold at BC (the grant RAM write address), and
the ports into the register keep 1,108.6 ps of setup at WC. The unit misses its
clock on two other paths at WC: by 53.3 ps from ``p1_idx_q`` to a host's
free-list read pointer (stage 1), and by 225.7 ps from the ``cfg_timeout`` port
through the timeout decision into ``resv_total_slots_q``. Hold misses by
10.0 ps at both corners from the ``ing_trk_alloc`` port into the static RAM
write data. The tracker was not synthesized as a unit on this landing without
the register, so these three paths cannot be compared with the sources before
it. The full top was not synthesized with the register.

Units
~~~~~

Five units of the cut-through data path were synthesized again on the
sources of this landing on 21 December 2026, each with
``make synth UNIT=<module>``, the speed script and hierarchical mapping. Each
run took between 5 and 10 minutes on the shared machine, whose load average
stayed between 12 and 19 on its 8 cores while the full top ran beside them.
The synthesis check reported no problem in any of them. Flops are the
sequential cells of the synthesized netlist, and the area is the Yosys area
after mapping, macros included.

.. list-table:: Post-synthesis timing per unit, this landing (``make synth UNIT=<module>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Flops
     - Area (um2)
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``lbn_arbiter``
     - 23,798
     - 0
     - 1,254
     - 2,692
     - 501.6
     - -401.3
     - 1224.9
     - 199.4
   * - ``lbn_deframer``
     - 34,913
     - 0
     - 5,281
     - 4,690
     - 588.5
     - -184.3
     - 1260.5
     - 306.4
   * - ``lbn_egress``
     - 60,458
     - 31
     - 6,507
     - 16,041
     - -86.6
     - 85.3
     - 938.2
     - 525.3
   * - ``lbn_ingress``
     - 12,560
     - 0
     - 1,657
     - 1,680
     - 350.9
     - -122.0
     - 1146.4
     - 552.0
   * - ``lbn_tlp_store``
     - 24,548
     - 11
     - 2,525
     - 6,036
     - 796.7
     - 92.5
     - 1365.4
     - 735.1

All clocks are ``clk_core``. ``lbn_egress`` is the only unit that misses
533 MHz between registers. The arbiter, deframer and ingress fail on port
paths only, which in the unit run carry the full core port budget at both
ends. In the full top, where the far side is real logic, the arbiter's path
becomes part of the failing ingress store loop, the deframer's parse fails
into the tracker hosts from ``active_q`` (-300.0 ps), and the pending credit
counts of the ingress do not fail (see Full top before the core-clock changes). The egress store in ``lbn_egress`` has 31 tiles
(``fakeregfile_128x64``, 8,531 um2), and its standard cells take 7,510 um2, of
which 2,387 um2 are sequential.

.. list-table:: Failing setup paths of the units at WC, this landing (``make synth UNIT=<module>``)
   :header-rows: 1

   * - Unit
     - Start and end
     - Endpoints
     - Worst slack
     - Depth (cells)
     - What makes it long
   * - ``lbn_egress``
     - ``u_store.u_core/posted_popped_q`` to ``out_slots_q`` and
       ``data_used_q`` of the class queues
     - 13
     - -86.6
     - 44
     - The ordering check of a class queue (``head.stamp - posted_popped``
       against the posted backlog) makes its head eligible. The egress class
       pick turns the eligible heads into ``pop``, and ``pop``, buffered to
       about 50 loads, adds the popped head's slot count in the
       ``out_slots_next`` adder of the queue. The round robin makes the pop of
       one class depend on the eligibility of the others.
   * - ``lbn_egress``
     - ``wr_data_class_q`` to ``void_slots_q``
     - 2
     - -53.5
     - 41
     - The void skip of the written class (``void_slots_q`` against the write
       count) sets the store write count. That count goes through the
       written-slot adder and the committed minus written subtraction of
       ``lbn_egress_track`` to ``missing``, which is added to ``void_slots_q``
       at a re-initialization.
   * - ``lbn_egress``
     - ``wr_data_class_q`` to ``cur_dead_q``
     - 1
     - -13.5
     - 41
     - The same chain as above, ending in ``dying`` and the reader's
       ``cur_short`` test.
   * - ``lbn_arbiter``
     - port ``cm_arb_cpl_hdr_avail`` to port ``arb_st_pop``
     - 12
     - -401.3
     - 23
     - The completion header space of the credit manager decides the NP grant
       and with it the store pop without a register, so both port budgets
       fall on one path.
   * - ``lbn_deframer``
     - port ``lrx_dfr_beat_idx`` to ports ``dfr_trk_end`` and
       ``dfr_trk_req_open``
     - 5
     - -184.3
     - 17
     - The stage-0 slot parse drives the tracker's end and open flags without
       a register, so both port budgets fall on one path.
   * - ``lbn_ingress``
     - port ``st_ing_rel_class`` to ``pend_data_q`` and ``pend_hdr_q``
     - 27
     - -122.0
     - 27 to 28
     - The store release is decoded by class and added to the pending credit
       counts, and the gap to the held credits is computed in the same cycle.

The egress pick through the 640-entry dead-flag mux of ``lbn_egress_track``
does not fail. Its worst path, from ``pop_ptr_q`` through the header base add
and the mux to ``out_slots_q``, keeps 18.1 ps at WC, and the worst path from a
``dead_q`` flag keeps 260.4 ps. The post-synthesis hold slack of
``lbn_tlp_store`` at its header tile write data is -10.0 ps in the unit run,
at a port with the 40 ps minimum input delay, and is left to hold repair.

Registered grant loop
~~~~~~~~~~~~~~~~~~~~~

After the arbiter's pop was registered and the eligibility of every ring's
head and next entry moved into the arbiter's first stage, the arbiter and the
ingress store were synthesized again on the sources of that change on
21 December 2026, one run at a time on two cores while the machine's load
average stayed between 27 and 35. ``lbn_tlp_store_core`` was built with the
ingress parameters (``make synth UNIT=lbn_tlp_store_core NUM_CORES=2
VERILOG_TOP_PARAMS="PREFETCH 4 POP_REGISTERED 1"``), and the arbiter with
``make synth UNIT=lbn_arbiter NUM_CORES=2``. The synthesis check reported no
problem in either run. The full top was not synthesized again.

.. list-table:: Post-synthesis timing after the registered grant loop (``make synth UNIT=<module>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``lbn_arbiter``
     - 26,547
     - 0
     - 3,506
     - 441.8
     - -0.0
     - 1184.5
     - 694.0
   * - ``lbn_tlp_store_core`` (ingress parameters)
     - 31,720
     - 11
     - 6,933
     - 575.9
     - -105.6
     - 1253.9
     - 347.6

The arbiter's worst internal path runs from ``popped_q`` through the decision
to ``deficit_q`` and keeps 441.8 ps. The earlier port failure from
``cm_arb_cpl_hdr_avail`` to ``arb_st_pop`` (-401.3 ps) is gone, because the pop
now leaves from a register. The worst port path (six ``deficit_q`` endpoints
at -0.0 ps) starts at ``trk_arb_expired`` and runs through the 512-input
reduction that finds an expiry since the checks, then through the decision.
In the unit run the port carries 560 ps of input delay. In the full top the
bits are decodes of the tracker's state flops, which arrive a few gates after
the clock.

The store's four failing port paths (-105.6 to -86.2 ps) run from ``rd_pop``
to ``rd_head_eligible`` and ``rd_next_eligible``, the posted pop folded into
the order and IDO checks. In the unit run both ends carry the 560 ps port
budget, which leaves 755 ps for the logic. In the full top ``rd_pop`` comes
from the arbiter's pop register and the eligibility ends in one gate of the
arbiter's first-stage check before ``send_q``. Every path from ``rd_pop`` into
the store's own flops keeps more than 87 ps with the port budget.

The loop of the full top (the ingress store's ordering check through the class
and host round robin back into the ordering tables, -966.2 ps in 72 cells)
is cut in three places: the eligibility ends in the arbiter's first-stage
registers, the decision reads flops only, and the pop reaches the stores from
a register. No store's state depends on another host's head in the same cycle.
This is reasoned from the unit runs above, which cut the loop at their ports.
It was not measured in the full top. The discard index now reaches the
tracker from a register of its own, one cycle after the grant, and no longer
shares its flops with the grant index and the packer entry. Whether the
tracker's own path from that register (-149.6 ps before) now meets was not
measured either.

Receive pipeline and host status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The deframer and the egress were synthesized again on the sources of the
receive pipeline change (the tracker operations leave the deframer from stage 1
registers, the egress store is written from the deframer's output registers,
the egress pick takes its ordering state and dead flags from flops, and
``host_link_up`` and ``host_hot_reset`` are registered at the top), one run at
a time with ``make synth UNIT=<module> NUM_CORES=2 BUILD=build`` on
21 December 2026. The runs took 16 minutes (deframer) and 23 minutes (egress)
on the shared machine, whose load average stayed between 24 and 30 on its 8
cores. The synthesis check
reported no problem. The full top was not synthesized on these sources.

.. list-table:: Post-synthesis timing of the receive units, receive pipeline sources (``make synth UNIT=<module> NUM_CORES=2``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Flops
     - Area (um2)
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``lbn_deframer``
     - 37,493
     - 0
     - 5,972
     - 5,087
     - 593.8
     - 219.1
     - 1265.2
     - 671.1
   * - ``lbn_egress``
     - 62,552
     - 31
     - 5,953
     - 16,163
     - 16.9
     - -460.7
     - 991.6
     - 464.8

The deframer meets at both corners. Its port paths no longer run from
``lrx_dfr_beat_idx`` to the tracker ports, because the lookup, end and nullify
leave from registers, and its worst port path now starts at ``link_reset``.
The stage-0 parse ends in the stage 1 registers, so in the full top it no
longer reaches the tracker hosts.

The egress meets 533 MHz between registers by 16.9 ps (-86.6 ps before the
change). The worst internal path runs from the written count of
``lbn_egress_track`` through the cut-through test of a head, the class pick
and the pop to ``out_slots_q`` of a class queue. The ordering check, the dead
flag read and the void count are no longer on it. The void count of a
re-initialization now ends in ``void_slots_q`` with 300 ps or more to spare,
and ``cur_dead_q`` with 300.3 ps. The worst port path (-460.7 ps) starts at
``dfr_eg_data_class`` and runs through the void skip into ``data_used_q`` of a
class queue. It carries the full 560 ps input budget in the unit run, while in
the full top it starts at the deframer's output register, since the egress
input register was removed. The same path from ``void_slots_q``, a register
of the egress, keeps 34.3 ps.

On the same sources ``perf_cut`` measured at most 44 cycles of idle-link
latency over its 240 types and sizes and 213.4 Gb/s (4 DW headers) and
226.0 Gb/s (3 DW headers), and ``perf`` measured 213.3 Gb/s and 226.0 Gb/s.

The other units were not synthesized again, among them ``lbn_cpl_tracker``
and ``lbn_trk_host``, which have changed since. Their figures below are from an
earlier landing, before the cut-through data path, and are kept for reference.
Every unit in that table was mapped with the speed script, except
``lbn_cpl_tracker``, which uses the area script as the full top does. Units
marked flat were synthesized before ``SYNTH_HIERARCHICAL`` was set and are
otherwise identical runs.

.. list-table:: Post-synthesis timing of the other units, earlier landing (``make synth UNIT=<module>``)
   :header-rows: 1

   * - Unit
     - Clock
     - Cells
     - Macros
     - WC internal
     - WC port
     - BC internal
     - BC port
   * - ``lbn_cpl_tracker``
     - ``clk_core``
     - 153,438
     - 80
     - 44
     - -0.1
     - 1042
     - 638
   * - ``lbn_crc32`` (flat)
     - ``clk_core``
     - 4,899
     - 0
     - 1264
     - 788
     - 1586
     - 1064
   * - ``lbn_credit_mgr`` (flat)
     - ``clk_core``
     - 18,453
     - 0
     - 575
     - 131
     - 1252
     - 746
   * - ``lbn_firewall`` (flat)
     - ``clk_core``
     - 2,283
     - 0
     - 1210
     - 692
     - 1566
     - 1020
   * - ``lbn_flit_fifo``
     - ``clk_core``
     - 31,739
     - 0
     - 1346
     - 890
     - 1615
     - 1117
   * - ``lbn_flit_fifo``
     - ``clk_tx``
     - 31,739
     - 0
     - 1539
     - 909
     - 1785
     - 958
   * - ``lbn_flit_packer``
     - ``clk_core``
     - 43,922
     - 0
     - 1107
     - 214
     - 1508
     - 496
   * - ``lbn_host_state`` (flat)
     - ``clk_core``
     - 1,763
     - 0
     - 1268
     - 662
     - 1591
     - 710
   * - ``lbn_lane_align``
     - ``clk_rx``
     - 1,417
     - 0
     - 1246
     - 1085
     - 1643
     - 1301
   * - ``lbn_link_rx`` (flat)
     - ``clk_core``
     - 2,583
     - 0
     - 1201
     - 763
     - 1555
     - 1051
   * - ``lbn_link_tx`` (flat)
     - ``clk_core``
     - 33,583
     - 2
     - 933
     - 57
     - 1426
     - 427
   * - ``lbn_mgmt``
     - ``clk_core``
     - 9,138
     - 0
     - 1015
     - 808
     - 1470
     - 1073
   * - ``lbn_order_queue`` (flat)
     - ``clk_core``
     - 3,756
     - 0
     - 1037
     - 211
     - 1477
     - 497
   * - ``lbn_phy_rx``
     - ``clk_rx``
     - 47,095
     - 0
     - 850
     - 825
     - 1452
     - 865
   * - ``lbn_phy_tx`` (flat)
     - ``clk_tx``
     - 4,133
     - 0
     - 1283
     - 543
     - 1660
     - 780
   * - ``lbn_regs``
     - ``clk_core``
     - 28,893
     - 0
     - 900
     - 356
     - 1411
     - 559
   * - ``lbn_replay_buf`` (flat)
     - ``clk_core``
     - 1,673
     - 2
     - 1585
     - 1033
     - 1624
     - 1066
   * - ``lbn_train_ctrl``
     - ``clk_core``
     - 2,098
     - 0
     - 1215
     - 847
     - 1561
     - 1094
   * - ``lbn_trk_host``
     - ``clk_core``
     - 35,077
     - 20
     - 203
     - 81
     - 1002
     - 558

On the earlier landing every one of these units met its clock between
registers at both corners. ``lbn_cpl_tracker`` missed at a port by 0.1 ps, and
five more port paths had less than 250 ps left. They are listed below with the
RTL structure that makes them long.

.. list-table:: Paths for the designers, earlier landing
   :header-rows: 1

   * - Unit
     - Path
     - Slack (WC)
     - What makes it long
   * - ``lbn_link_tx``
     - ``cfg_ack_timer`` to ``ltx_cm_upd_taken``
     - 57 (port)
     - The NOP decision compares ``idle_timer_q`` with ``cfg_ack_timer``
       (16 bits) in the cycle that selects the flit source, and
       ``ltx_cm_upd_taken`` (``header_build``) leaves the unit without a
       register and continues in ``lbn_credit_mgr``. After global routing the
       same chain (``idle_timer_q`` to ``built_beat_q``) is the worst internal
       path of the unit. Registering the timer comparison removes it.
   * - ``lbn_order_queue``
     - ``data_size`` to ``free_data``
     - 211 (port)
     - ``free_data`` is a subtraction (``data_size - data_used_q``) driven
       straight to the port and used by the credit manager in the same cycle.
   * - ``lbn_flit_packer``
     - ``link_reset`` to ``pk_st_rd_count``
     - 214 (port)
     - ``link_reset`` reaches the store read request through the packer
       without a register. It closes if ``link_reset`` leaves a flop at its source.
   * - ``lbn_cpl_tracker``
     - ``arb_trk_grant_idx`` to ``p1_dyn_fwd_data_q`` of a host
     - -0.1 (port), 44 from ``scan_ptr_q`` to the scan RAM write data
       (internal)
     - The grant index is compared with the stage-1 index and the entry state
       (``grant_now``), and the reservation left after a partial completion
       is computed from the grant data in the same cycle. In the full top the
       grant leaves a flop of the arbiter and the path keeps 104.0 ps.
       Internally, the allocation timestamp compares ``alloc_idx`` with
       ``scan_ptr`` and increments ``scan_now`` before the tile write.
   * - ``lbn_trk_host``
     - ``grant_idx`` to ``resv_total_slots_q``
     - 81 (port), 203 from ``p1_idx_q`` to the free list pointers (internal)
     - The grant is applied only if the entry is queued, which is a 512-to-1
       read of ``state_q`` at ``grant_idx``, and the reservation totals add
       the grant in the same cycle. Internally, stage 1 reads the entry state
       at ``p1_idx_q``, decides the commit and pushes the index into the free
       list in one cycle.
   * - ``lbn_credit_mgr``
     - ``cfg_credit_refresh`` to ``cm_ltx_upd``
     - 131 (port)
     - The refresh timer is compared with the configuration input in the
       cycle that builds the update. It closes if the register file drives
       ``cfg_credit_refresh`` from a flop.

Two units are large for their function. ``lbn_flit_fifo`` is 31,739 cells,
almost all of them the 6,144 storage flops and the read multiplexer of the
512-bit beat. ``lbn_flit_packer`` is 43,922 cells.

Layout of ``lbn_link_tx`` (``make pnr UNIT=lbn_link_tx``, two replay tiles,
about 45,000 instances after placement) passed floorplan, macro placement,
placement, clock tree synthesis and global routing. Global routing reported
no overflow. The worst setup slack at WC with global-route parasitics was
3.9 ps (``idle_timer_q`` to ``built_beat_q``). Hold repair after clock tree
synthesis inserted 4,935 buffers, on paths from the unit's input ports such as
the replay tile data inputs (50 ps hold time) and ``rst_n``, because the unit
run gives its inputs only the 40 ps minimum delay.
Detailed routing had started when these figures were written down, so no
routed figure, router DRC count or sign-off slack is given for it.

Registered partition apply
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress was synthesized on the sources of the registered partition apply
and, for comparison, on the sources just before it, each with
``make synth UNIT=lbn_ingress NUM_CORES=2 BUILD=build`` on 22 December 2026.
The unchanged ingress store was synthesized once more on the same sources with ``make synth UNIT=lbn_tlp_store_core NUM_CORES=2 BUILD=build
VERILOG_TOP_PARAMS="PREFETCH 4 POP_REGISTERED 1"``, for the path that starts at
its apply input. Yosys took about two minutes for each ingress run and four
for the store on the shared machine, whose load average stayed between 9 and
23 on its 8 cores. The synthesis check reported no problem in any run. The
full top was not synthesized again.

.. list-table:: Post-synthesis timing of the ingress (``make synth UNIT=lbn_ingress NUM_CORES=2``)
   :header-rows: 1

   * - Sources
     - Cells
     - Flops
     - Area (um2)
     - WC setup internal
     - WC setup port
     - WC hold internal
     - WC hold port
     - BC setup internal
     - BC setup port
     - BC hold internal
     - BC hold port
   * - before the change
     - 12,773
     - 1,663
     - 1,707
     - 297.9
     - -159.6
     - 80.7
     - 21.1
     - 1128.7
     - 464.1
     - 38.0
     - 18.5
   * - registered apply
     - 12,614
     - 1,664
     - 1,693
     - 324.6
     - -138.6
     - 80.1
     - 21.1
     - 1138.8
     - 622.5
     - 37.4
     - 18.5

Before the change ``ing_st_apply`` was combinational. Its worst path ran from
``cfg_ring`` through the ring compare to the port and kept 166.5 ps at WC with
both port budgets, that is about 590 ps of logic in the ingress, all of which
lay on the failing path of the full top. Now the apply leaves the QN output of
its flop through one inverter.

.. list-table:: Partition paths of the ingress at WC after the change (``make synth UNIT=lbn_ingress NUM_CORES=2``)
   :header-rows: 1

   * - Start
     - End
     - Setup slack
     - Hold slack
   * - apply flop
     - port ``ing_st_apply``
     - 1213.8
     - 67.9
   * - registers (``applied_ring_q``)
     - apply flop
     - 1378.7
     - 140.8
   * - port ``cfg_ring``
     - apply flop
     - 961.0
     - 142.2
   * - port ``cfg_ring``
     - port ``ing_st_ring``
     - 725.1
     - 35.1

``cfg_ring`` still reaches ``ing_st_ring`` without a register, for the store's
own load in the first cycle after reset. In the store it ends at the partition
registers, two small adders behind the port, and does not reach the class
queues or the ordering tables. The worst port path of both runs is the flush
recovery of the pending data credits, from the store's free counts or release
class with the 560 ps input budget. In the full top these inputs come from
the store's registers. The remaining store part of the old failing path
starts at the apply flop, about 100 ps after the clock edge. In the store run
the path from ``cfg_apply`` to the ID-based ordering table (``g_ido.pending_q``)
takes 1193.7 ps after the 560 ps input budget and keeps 87.4 ps at WC. The
store's figures match those after the registered grant loop above (31,720
cells, 575.9 ps internal and -105.6 ps port at WC), because its RTL did not
change. With the apply arriving about 100 ps after the clock instead of
560 ps, this path would keep about 540 ps in the full top. That estimate adds
unit figures and was not measured in the full top.

Egress pick from registered arrival flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress was synthesized again after its pick was given registered arrival
flags (the first port beat and all data of each class head in the store,
formed a cycle ahead with the pop selecting), a registered test of whether the
reader can end beside a local completion, and a void cut formed per class. The
run was ``make synth UNIT=lbn_egress NUM_CORES=2 BUILD=build`` on
22 December 2026. It took 18 minutes on the shared machine, whose load average
was about 20 on its 8 cores. The synthesis check reported no problem.

.. list-table:: Post-synthesis timing of ``lbn_egress`` with registered arrival flags (``make synth UNIT=lbn_egress NUM_CORES=2``)
   :header-rows: 1

   * - Cells
     - Macros
     - Flops
     - Area (um2)
     - WC internal
     - WC port
     - BC internal
     - BC port
     - WC hold
     - BC hold
   * - 62,811
     - 31
     - 5,960
     - 16,178
     - 298.9
     - -160.9
     - 1125.3
     - 615.2
     - 21.1
     - 23.6

The pick no longer waits for the written and popped counts of
``lbn_egress_track``, so the pop reaches the class queue counters from flops
and the credit compare only. The worst internal path now runs from
``void_slots_q`` through the next written count to ``reader_may_end_q``, and
the worst path into ``data_used_q`` keeps 401.7 ps (16.9 ps before, on the
path from the written count through the pick). The worst port path
(``dfr_eg_hdr_valid`` through the track's backlog to ``void_slots_q``,
-160.9 ps against -460.7 ps before) carries the 560 ps input budget of the
unit run, while in the full top it starts at the deframer's output register.
The full top was not synthesized on these sources. The ``perf`` and
``perf_cut`` cases of ``make perf``, run on them through ``dv/run_tests.sh``,
measured 213.3 Gb/s and 225.6 Gb/s (``perf``) and 213.4 Gb/s and 226.0 Gb/s
with at most 44 cycles of idle-link latency over its 240 types and sizes
(``perf_cut``), the figures before the change.

Layout
------

The full top is about 1.08 million cells after synthesis, far above what the
stock flow places and routes on these machines, so ``make pnr`` takes the
design one unit module at a time, from the same ``syn/config.mk`` and
constraint file. Each unit module of ``lbn_d2d`` is run at the parameters of
its instances in the top, which are the module defaults except where the
table says otherwise.

``make pnr UNIT=<module>`` ends with ``syn/pnr_report.py``, which reads the
flow's metrics of the final and routing steps and the timing report of the
routed design. It prints the cell and macro counts, the area and utilization,
the routed and unrouted signal nets, the router DRC count and the worst setup
and hold slack per clock, corner and path kind. It fails when a report, a
metric or a slack line is missing or a line cannot be parsed, and exits with
status 2 when sign-off is not met (an unrouted net, a DRC violation or a
negative slack). A signal net with two or more pins and no wire counts as
unrouted.

.. list-table:: Unit layouts at 533 MHz core and 500 MHz word clocks
   :header-rows: 1

   * - Unit
     - Cells (with fill and tap)
     - Macros
     - Area (um2)
     - Utilization
     - Nets, unrouted
     - DRC
     - WC setup, internal and port (ps)
     - WC hold
     - BC setup
     - BC hold
     - Sign-off
   * - ``lbn_phy_tx``
     - 13,643
     - 0
     - 737.5
     - 45.9%
     - 6,092, 0
     - 0
     - 975.4, 593.7
     - 51.8, 15.9
     - 1,482.1, 781.8
     - 15.9, 15.2
     - met

The run was made with ``make pnr UNIT=lbn_phy_tx NUM_CORES=4`` on the sources
of this landing after the training-word repair, which is the last change to
``lbn_phy_tx``, and with the sign-off constraints of Constraints (clock
uncertainty, port drive and load). It took 11 minutes. The layout of the
previous landing, before the repair and with ideal ports and clocks, had
13,398 cells, 721.6 um2 and 5,962 nets, and met with WC setup 991.8 and
635.8 ps, WC hold 66.8 and 24.6 ps, BC setup 1,520.6 and 840.6 ps and BC hold
30.9 and 27.0 ps. ``make gls UNIT=lbn_phy_tx`` on the new netlist passes (2
control outputs of 4, none at X).

Gate-level reset check
~~~~~~~~~~~~~~~~~~~~~~

``make gls UNIT=<module>`` simulates the synthesized netlist of ``make
synth`` or ``make pnr`` (``1_2_yosys.v``) in Icarus with the ASAP7 cell
models (the ``*RVT*.v`` files and ``empty.v`` of the platform) and the
project's macro models. A testbench written by ``syn/gls_reset.py`` for the
module's ports starts every flop at X, holds the inputs at 0 and the resets
low for 16 cycles, releases the resets and checks, from the 8th cycle after
release for 56 cycles, that no control output (a port whose name contains
``valid``, ``ready``, ``cred``, ``release``, ``irq``, ``pready``,
``pslverr``, ``prdata``, ``link_up`` or ``hot_reset``) carries an X. Other
outputs that carry an X are listed. The check fails when the netlist, a
clock or reset port or a control output is missing.

.. list-table:: Gate-level reset check
   :header-rows: 1

   * - Netlist
     - Control outputs checked
     - Result
   * - ``lbn_phy_tx``
     - 2 of 4
     - pass, no output at X

Gate-level smoke test
~~~~~~~~~~~~~~~~~~~~~

``make gls-smoke`` runs the ``smoke`` top-level test on the full top's
synthesized netlist (``GLS_NETLIST``, by default the ``1_2_yosys.v`` of ``make
synth``). Both dies instantiate the one netlist module ``lbn_d2d``, and the
testbench of the RTL runs drive them through their ports only. The build
(``dv/gls/lbn_top_gls_tb.f``) takes the testbench files and the package of the
RTL build, the project's macro models for the ``fakeram7_256x256`` and
``fakeregfile_128x64`` tiles and the netlist, and leaves out the bound checkers
and the RTL modules. The test runs in Verilator with the arguments of the RTL
run (``top_smoke_1``), so it passes only with every scoreboard check of that
run.

Verilator does not take the sequential UDPs and specify blocks of the
platform's cell models, so the cells are simulated from functional models.
``dv/gls/asap7_cells.py`` writes ``dv/gls/asap7_cells.v`` from the RVT TT
liberty files of the platform (``SIMPLE``, ``AO``, ``OA``, ``INVBUF`` and
``SEQ``), 202 cells in all. A combinational output is the cell's ``function``
attribute, and a flop or latch follows its ``ff`` or ``latch`` group, with the
asynchronous clear and preset and the value when both are active. The
integrated clock gates are written by hand from their state table (enable
latch open while the clock is low). The file is generated and is not edited.

Verilator inlines every cell instance before it optimizes, which costs about
twice the memory of the logic the cells hold. ``dv/gls/expand.py`` therefore writes a copy of the netlist in which each
cell is replaced by the assignments and the flop process of its model, with
the flops of one clock and reset grouped in one process, and the build reads
that copy. On the ``lbn_phy_rx`` netlist (47,188 cells) Verilator took 45 s of
processor time and 370 MB on the expanded copy, against 807 MB and more than
95 s with the cell instances.

The build and the run are watched by ``dv/gls/watch.sh``, which sums the
resident memory of the whole process group and stops it past
``GLS_MEMORY_GB`` (8 by default) or past ``GLS_BUILD_SECONDS`` and
``GLS_RUN_SECONDS``. The build differs from the RTL one only where run time
and memory are concerned. The dataflow graph pass is off (``-fno-dfg``),
Verilator exits before the C++ compile starts, and the C++ is compiled at
``-O0`` unless ``GLS_OPT`` says otherwise.

Cell model check
^^^^^^^^^^^^^^^^

``make gls-cells [UNIT=<module>]`` checks that ``dv/gls/asap7_cells.v`` is
what the generator writes from the liberty files, and then compares the
models with the platform's UDP models in Icarus (``dv/gls/cell_check.py``).
Two netlists are simulated. One holds one instance of every modelled cell
(``every``), and the other is the unit's synthesized netlist. Every input but
the clock gets a new value from a xorshift generator halfway through each low
phase of the clock, the reset ports included, so that the asynchronous clear
and preset are exercised. Every output bit is compared in every cycle, X
included, between the platform models and the functional models, and then the
expanded netlist in Icarus. The expanded netlist is then run in Verilator, which
has no X, and compared in the cycles in which the reference has no X. The
check fails on any difference, or when fewer than one cycle in ten changes an
output.

.. list-table:: Cell model check
   :header-rows: 1

   * - Netlist
     - Cells
     - Cycles
     - Compared
     - Result
   * - every cell
     - 202
     - 20,000
     - platform and functional models in Icarus, functional models in Verilator
     - pass, no difference
   * - every cell
     - 202
     - 5,000
     - also the expanded netlist in Icarus and in Verilator
     - pass, no difference
   * - ``lbn_phy_tx``
     - 4,487 (41 types)
     - 10,000
     - platform and functional models in Icarus, functional models in Verilator
     - pass, no difference
   * - ``lbn_phy_tx``
     - 4,487 (41 types)
     - 5,000
     - also the expanded netlist in Icarus and in Verilator
     - pass, no difference
   * - ``lbn_phy_rx``
     - 47,188 (60 types)
     - 2,000
     - platform, functional and expanded in Icarus, X included
     - pass, no difference

The rows of 20,000 cycles for every cell and 5,000 for ``lbn_phy_tx`` with the
expanded netlist are what ``make gls-cells UNIT=lbn_phy_tx`` runs (7 min).

A copy of the models with the value of ``DFFASRHQNx1`` for clear and preset
together inverted, and a copy with ``AO21x1`` reduced to its AND term, each
failed the check (every-cell and ``lbn_phy_tx`` netlists).

Full top
^^^^^^^^

The netlist of a full-top ``make synth`` run made for this check (Yosys took
2 h 17 min) holds 1,327,609 standard-cell instances, counted in the file, of 70 types, 165,332 of them flops
(``DFFHQx4`` and ``DFFASRHQNx1``), and 248 ``fakeregfile_128x64`` and 2
``fakeram7_256x256`` macros. It uses no latch, no clock gate and no cell
outside the check above. The expanded copy is 109 MB.

The reference run ``top_smoke_1`` (RTL, ``dv/run_tests.sh``) passed in 1 s of
run time, with the tunnels up after 422 cycles and 15 and 16 TLPs received by
the two dies. Its build took 100 min of wall time at a load average of 30 to 50.

.. list-table:: Full top at gate level
   :header-rows: 1

   * - Run
     - Limit
     - Result
   * - ``make gls-smoke``, Verilator build
     - 8 GB, 22 min
     - stopped when Verilator passed 8 GB (8,378 MB) 339 s after it started,
       before it had written any C++. It held 7.6 GB two minutes in.
   * - ``make gls UNIT=lbn_d2d``, Icarus with the platform models
     - 6 GB
     - stopped when ``ivl`` passed 6 GB (6,660 MB) 51 s after the start,
       while it compiled the netlist, before simulation

The smoke test on the netlist was therefore not run, and no gate-level result
is claimed for the full top. The expansion before the build took about 80 s. The memory of the
Verilator build is far above the figure scaled from ``lbn_phy_rx`` (about 6.5
GB with the testbench), so that figure is no guide for the full top. The
Icarus reset check peaked at 424 MB on ``lbn_phy_rx``.

Not run
-------

The following were not run, and nothing here is claimed for them:

* the ``smoke`` top-level test and the gate-level reset check on the full
  top's netlist, whose builds were stopped at the limits given in the
  gate-level smoke section
* the cell model check on the ``lbn_phy_rx`` netlist in Verilator, because
  every cycle of its reference trace carries an X on a data output
* layout of the units not in the layout table. ``lbn_phy_rx`` was started
  after ``lbn_phy_tx`` and stopped during global routing to free the machine
  for the test run before landing
* synthesis of the small wrappers on their own
* layout of the full top, which ``make pnr`` refuses
* recovery and removal checks, which wait for the buffered reset nets of a
  layout
