Kawau-GBDT implementation
=========================

Kawau-GBDT is synthesized and laid out unit by unit with the OpenROAD flow scripts (ORFS) on ASAP7,
against one set of constraints, ``syn/kw.sdc``, at a clock period of 2.78 ns. ``make synth`` times
every unit at the shipped size before placement, and ``make pnr`` lays each unit out at a layout
build of the configuration struct and signs it off at the slow (WC) and fast (BC) corners.
``make gls`` synthesizes the whole block at a reduced build for a gate-level check.

Synthesis
---------

Synthesis flow
~~~~~~~~~~~~~~

``make synth`` synthesizes every unit of the shipped build on its own and times each netlist with
OpenSTA at the slow corner against ``syn/kw.sdc``. ``make synth-unit UNIT=<unit>`` does the same
for one unit. Extraction and the flat units use the slang front end, and units with kept blocks use
the Yosys reader. Synthesis runs with ``-noabc``, and the RAMs are fakeregfile tiles behind
``kw_ram_1r1w``. Each unit is elaborated inside ``kw_top``, so its struct ports have their
full-size widths.

The per-tree node banks (``kw_node_tree``), the pool rows of 32 comparators (``kw_binner_group``)
and the feature lanes (``kw_feature_lane``) are kept as modules. Identical copies are merged, and
ORFS maps each once with ``SYNTH_HIERARCHICAL=1``, because ABC did not finish within an hour on the
flat netlists. Extraction keeps one ``kw_feature_lane``, one ``kw_binner_group`` and one
``kw_node_tree``, and OpenROAD then links the netlist flat, so every later stage of the layout
works on the whole unit.

``make synth-unit UNIT=kw_front`` synthesizes ``kw_ingress``, ``kw_msgsplit`` and ``kw_extract``
together, so that the front-end paths are timed whole. A registered unit port is given a fifth of
the period on each side, and the four unit outputs that are not registered share one period with
the unit that they drive, as ``syn/kw.sdc`` states. The timing is before placement (ideal clock, no
wire load). Only data pins and outputs are checked, because the reset net is not buffered yet.
``scripts/synth_table.py`` prints the figures of a unit and its slack per stage edge.

Synthesis results
~~~~~~~~~~~~~~~~~

The figures come from ``make synth-unit UNIT=<unit>`` (lines ``synth: worst setup slack`` and
``synth: <n> flops``), one unit at a time with ``NUM_CORES=2`` on a machine shared with layouts and
simulations. Each row names the RTL commit that it synthesized. Synthesis is timed for setup only,
so the hold uncertainty of ``syn/kw.sdc`` does not enter these figures. The ``kw_ingress`` and
``kw_ctx`` rows come from commit 5321adb (RTL 8a632a9), on a machine shared with simulation builds,
and ``kw_ingress`` gave the same figures there as on RTL 674f59d. ``make synth-unit UNIT=kw_front``
was not run on RTL 674f59d or later.

.. list-table:: ``make synth-unit UNIT=<unit>`` at the shipped size
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Flops
     - Area (um2)
     - Worst setup slack (ps)
     - Note
   * - ``kw_ingress``
     - 8a632a9
     - 7,742
     - 2,097
     - 1,356
     - +524.9
     -
   * - ``kw_msgsplit``
     - 674f59d
     - 2,550
     - 258
     - 314
     - +719.1
     -
   * - ``kw_extract``
     - 674f59d
     - 95,137
     - 10,092
     - 11,355
     - +643.2
     - 4 key copies
   * - ``kw_instcam``
     - 674f59d
     - 119,699
     - 17,108
     - 16,155
     - -127.2
     - the ``ram_read_o`` side of the CAM to state RAM crossing, see below
   * - ``kw_state``
     - 8a632a9
     - 88,132
     - 12,887
     - 17,208
     - +181.5
     - 20 RAM tiles and the 16-entry pending-write buffer with 8 head pointer copies
   * - ``kw_feature``
     - 674f59d
     - 167,542
     - 20,896
     - 20,936
     - +832.9
     - 32 copies of the map and lanes
   * - ``kw_binner``
     - 674f59d
     - 1,421,587
     - 73,154
     - 152,721
     - +561.3
     - 32 copies of the bins and tree slot
   * - ``kw_node``
     - 674f59d
     - 1,091,146
     - 50,636
     - 125,108
     - +503.3
     -
   * - ``kw_tree``
     - 674f59d
     - 507,257
     - 69,545
     - 62,820
     - +522.5
     -
   * - ``kw_align``
     - 674f59d
     - 22,803
     - 3,856
     - 3,052
     - +711.5
     -
   * - ``kw_ctx``
     - 8a632a9
     - 4,961
     - 560
     - 698
     - +1,451.6
     -
   * - ``kw_csr``
     - 674f59d
     - 16,082
     - 2,950
     - 2,326
     - +1,468.4
     - 4 commit copies

``kw_instcam`` misses before placement on its side of the CAM to state RAM crossing. Its output
gate is an unsized x1 cell, and ``syn/kw.sdc`` loads ``ram_read_o`` with the 93.7 fF of the 20 RAM
address pins that it drives in ``kw_state``. Its layout sizes that gate and meets the crossing
budget with +153.1 ps of setup at the slow corner on RTL 674f59d (see `Layout results`_).

Stage edges
~~~~~~~~~~~

The table gives, for each stage edge, the worst setup slack of the paths that end there, from the
same ``make synth-unit`` runs (``scripts/synth_table.py`` over all twelve units). The ``kw_state``
figures are of RTL 8a632a9, with the head pointer copies, those of ``kw_ingress`` and ``kw_ctx`` of
RTL 8a632a9 as well, and the others of RTL 674f59d.

.. list-table:: Worst setup slack per stage edge
   :header-rows: 1

   * - Edge
     - Slack (ps)
     - Unit and path
   * - E0
     - +2,137.3
     - ``kw_ingress``, ``s_axis_tvalid`` to its capture flop with no logic between
   * - E1
     - +643.2
     - ``kw_extract``, type entry registers (``kw_msgsplit`` +719.1 from the payload end
       crossing)
   * - E2
     - +645.3
     - ``kw_extract``, field overflow count (lane selects +903.1, key copies +1,244.5)
   * - E3
     - +181.5
     - ``kw_state``, the state RAM side of the CAM crossing (the ``kw_instcam`` side has -127.2,
       see above)
   * - E4
     - +1,325.0
     - ``kw_feature``, field minus offset (``kw_state`` +1,328.6 with the forwarding from the
       pending-write buffer)
   * - E5
     - +890.7
     - ``kw_feature``, feature values. The ``kw_binner`` comparator lane selects have +1,606.0
   * - E6
     - +561.3
     - ``kw_binner``, the per-tree copies of the bins (``kw_state`` pending-write buffer +1,816.1)
   * - E7
     - +503.3
     - ``kw_node`` side of the node to tree crossing (``dirs_t``, 1,780 ps). The ``kw_tree`` side
       (1,000 ps, through the leaf select to the leaf registers) has +522.5, the node banks
       +1,487.7 and the ``kw_state`` RAM write row +1,453.5
   * - E8
     - +1,799.8
     - ``kw_tree``, carry-save sum with the action thresholds
   * - E9
     - +711.5
     - ``kw_align``, from the ``score_t`` crossing to the port register (the side of ``kw_tree``
       has +918.9)
   * - E10
     - +2,022.2
     - ``kw_align``, from the port register to ``m_dec_data``

Register copies in synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register copies of the design (see Register copies in the design guide) share their inputs, so
synthesis would merge each set of copies back into one flop. Every copy is declared
``(* keep *)``. ``scripts/extract_unit.tcl`` gives the flops that drive such a variable the keep
attribute and writes the unit netlist with that attribute alone, which the flow's readers pass to
the flops. For a unit without copies the netlist is the same, character for character, as the one
written without attributes (checked at ``KW_CFG_PNR`` for ``kw_msgsplit``, ``kw_align``,
``kw_ingress`` and the ``kw_state`` of RTL 674f59d). At ``KW_CFG_PNR`` the four commit copies of
``kw_csr`` add 225 flops after synthesis, as they should.

The pending-write buffer of ``kw_state`` keeps one copy of its head pointer per state word
(``head_copy_q`` in ``kw_state_pending``, 8 at the shipped size). Each copy is the select of the
16-to-1 multiplexer that picks one 64-bit word of the row written into the state RAM, so no single
register drives the select of the whole 512-bit row. On RTL eb9bcf6 the single ``head_q`` drove
8,391 loads in ``make synth-unit UNIT=kw_state``, and on RTL 8a632a9 each copy drives 1,025 to
1,184. The largest fan-out of the unit is now 1,793 loads, on the port ``slot_i``. Every copy loads
the same next head as
``head_q``, and the assertion ``a_head_copies_agree`` checks that each one equals ``head_q``. The
RAM write timing at the ports of ``kw_state`` is unchanged.

Fan-out
~~~~~~~

After every synthesis the timing step counts the loads of each flop output, input port and gate
output, through the buffers and inverters below it, because ABC splits every net into trees of at
most 10 pins. Clock pins, asynchronous set and reset pins and tie cells are counted apart. A
flop, port or RAM pin is named without its bus and generate indices, and a gate, or a flop that
synthesis named itself, is named after the flops, RAM outputs and ports that feed it. Drivers of
more than 10 loads are written to ``fanout.txt`` beside the netlist, with a hash of the RTL and of
``syn/config.mk``.

``make fanout`` compares the shipped build of each unit (from ``make synth-unit``) with its layout
build, which it synthesizes when its figures are missing or come from other RTL. It prints the
largest fan-out of each unit at both builds and every driver that drives more loads at the shipped
build than its signal does at the layout build, all of them in ``<BUILD_DIR>/syn/fanout.md``. It
fails on a unit without figures at either build and on any such driver.

The table comes from ``make fanout`` on RTL 674f59d, after ``make synth-unit`` of every unit, and
the target was not run again since. The ``kw_state`` row is of ``KW_CFG_PNR`` and predates the
pending-write buffer. ``kw_state`` is now laid out at ``KW_CFG_PNR_STATE``, where ``slot_i`` drives
449 loads against 1,793 at the shipped build (from the synthesis steps of ``make pnr`` and
``make synth-unit``), so its row would no longer show 0 drivers over the layout build. The
``kw_ctx`` row predates the state retirement count of eb9bcf6. The target fails, because 26,361
drivers at the shipped build drive more loads than their signal does at the layout build.

.. list-table:: ``make fanout``
   :header-rows: 1

   * - Unit
     - Largest fan-out, shipped build
     - Driver
     - Layout build
     - Largest fan-out, layout build
     - Drivers over the layout build
   * - ``kw_ingress``
     - 1,001
     - gate of ``ready_seen_q``, ``tvalid_q``
     - ``KW_CFG_PNR``
     - 1,001
     - 0
   * - ``kw_msgsplit``
     - 310
     - flop ``length_position_q``
     - ``KW_CFG_PNR``
     - 310
     - 0
   * - ``kw_extract``
     - 7,712
     - port ``readback_i``
     - ``KW_CFG_PNR_REDUCED``
     - 1,016
     - 100
   * - ``kw_instcam``
     - 4,160
     - flop ``query_q``
     - ``KW_CFG_PNR_REDUCED``
     - 4,160
     - 50
   * - ``kw_state``
     - 1,793
     - port ``slot_i``
     - ``KW_CFG_PNR``
     - 1,793
     - 0
   * - ``kw_feature``
     - 2,880
     - port ``readback_i``
     - ``KW_CFG_PNR_REDUCED``
     - 704
     - 2,559
   * - ``kw_binner``
     - 1,728
     - flop ``request_address_q``
     - ``KW_CFG_PNR_REDUCED``
     - 2,048
     - 12,279
   * - ``kw_node``
     - 5,531
     - port ``slot_i`` (context of one tree)
     - ``KW_CFG_PNR_REDUCED``
     - 2,270
     - 11,267
   * - ``kw_tree``
     - 2,048
     - port ``tree_slot_i`` (context of one tree)
     - ``KW_CFG_PNR_REDUCED``
     - 2,048
     - 92
   * - ``kw_align``
     - 2,050
     - flop ``u_log_fifo.read_pointer_q``
     - ``KW_CFG_PNR``
     - 2,050
     - 0
   * - ``kw_ctx``
     - 257
     - flop ``scan_flight``
     - ``KW_CFG_PNR``
     - 257
     - 0
   * - ``kw_csr``
     - 2,079
     - flop ``act_index``
     - ``KW_CFG_PNR``
     - 2,084
     - 14

Most of the drivers over the layout build drive loads that grow with the number of features,
types, descriptors or lanes, which the reduced layout build shrinks and the register copies do
not divide: the context and bin selects of the node copies in ``kw_node`` (32 features against 8),
the map and context selects of each comparator group in ``kw_binner``, the per-feature logic of
``kw_feature`` and the type table of ``kw_extract``. The inputs that feed the register copies
(``shadow_i`` and ``readback_i`` in ``kw_binner``, ``kw_node`` and ``kw_tree``, and the sources of
the copies in ``kw_feature`` and ``kw_binner``) drive one flop per copy, 32 at the shipped size.
Some rows compare a flop with a differently named register of the other build (``query_q`` of
``kw_instcam`` is ``u_entry_mux.select_i`` at the layout build), because the names come from
synthesis.

These nets are timed only before placement, by ``make synth-unit`` at the shipped size, because
every layout runs at a layout build.

Port drive and load
~~~~~~~~~~~~~~~~~~~

Every input is driven by ``INVx1``, which drives a port from the ``QN`` pin of a register after
synthesis. The consumer side of each combinational crossing is driven by ``BUFx4f``, because the
producer is timed against the whole far load and its layout sizes the last gate for it. Every
output is loaded with the pin capacitance of the far port's net at the shipped build, as
``scripts/fanout_table.py ports`` reports it from the fan-out data. Loads behind the far unit's
first buffers are timed inside that unit. Ports into ``kw_binner``, ``kw_node`` and ``kw_tree``
take the figure of one tree or comparator group, which one register copy drives at the shipped
build. Top-level outputs are loaded with one register input (0.5 fF). ``syn/kw.sdc`` gives the
value and its reason beside each port, and it stops on an output that has no load.

Every stage edge of a unit listed in ``kw_stage_edges`` of ``syn/stages.tcl`` needs a figure. The
timing step and ``scripts/synth_table.py`` both fail on an edge or a group without one.

Gate-level netlist
~~~~~~~~~~~~~~~~~~

``make gls`` synthesizes the whole ``kw_top`` at ``KW_CFG_SMALL`` with ORFS, runs ``smoke``,
``random``, ``ab_reset`` and ``ab_swap`` seed 1 on its netlist in Verilator, and resets the netlist
from unknown state in Icarus, with both lines driven alike and all 15 valid, ready and response bits
checked. The two A/B tests run both lines with wandering skew, loss and FCS errors, and
``ab_reset`` resets the block in mid-traffic. ``make gls-rtl`` runs the same builds and tests on
the RTL (for Icarus, a flat Verilog copy that Yosys writes), to check the testbench side without a
synthesis run.

With the second line it ran on commit 47e2315. The netlist had 741,702 cells, 74,657 flops and
32 RAM tiles. All four tests passed with every record compared bit for bit (762 records in
``random``, 307 after the reset in ``ab_reset``, 605 in ``ab_swap``), and all 15 control outputs
were known through reset with the data inputs at zero and unknown (12 of 15 unknown before reset).
Synthesis took 1,857 s at up to 2.6 GB, flattening 208 s at 8.6 GB and the Verilator build 793 s at
9.5 GB, on six cores beside a CI run on the other two.
The whole block is synthesized by ORFS from the RTL, not through ``scripts/extract_unit.tcl``, so
synthesis merges the register copies there, which changes no function.

Its last run on the single-line block was on commit 5321adb (RTL 8a632a9 with the layout build of ``kw_state``). The netlist
had 658,747 cells, 66,829 flops and 20 RAM tiles, with +603.6 ps of setup slack before placement at
the slow corner. Both tests passed, with every record compared bit for bit at L = 10 and spread 0
(762 records of 929 messages in ``random``). In Icarus 11 of the 14 valid, ready and response bits
are unknown before reset. All 14 are known and at their specified values from the fall of ``rst_n``
through 200 idle cycles after its rise, with the data inputs at zero and again unknown. Synthesis
took 1,955 s at up to 2.4 GB, flattening 225 s at 8.0 GB, the Icarus build 49 s at 6.4 GB and the
Verilator build 799 s at 8.2 GB, on a machine shared with a layout and simulation builds. The first
try at flattening was stopped by the kernel for memory while a detailed route ran beside it. The testbench reads the state
RAM by name only in the state tests, so ``scripts/gls.sh`` defines ``KW_NETLIST``, under which that
read stops the test with a message. At ``KW_CFG_PNR`` the whole block would be about 1.2 million
cells (an estimate from the unit synthesis figures), and its flattening and Verilator build would
not fit a 23 GB machine.

Layout
------

Layout flow
~~~~~~~~~~~

``make pnr`` lays out each unit on its own with the stock ORFS flow, from one configuration
(``syn/config.mk``) and one set of constraints (``syn/kw.sdc``). The whole block is far past 40,000
cells at every build that the testbench runs (607,082 cells at ``KW_CFG_SMALL`` in ``make gls``), so
it is laid out unit by unit. Five units use the layout build ``KW_CFG_PNR`` (8 trees,
256 comparators and the shipped size of everything else). The eight that pass 40,000 cells at that
build use a reduced layout build, which brings each of them under 40,000 cells (see `Reduced layout
build`_). ``kw_extract``, ``kw_instcam``, ``kw_feature``, ``kw_binner``, ``kw_node`` and ``kw_tree``
use ``KW_CFG_PNR_REDUCED`` (1 tree, 32 comparators, 64 instruments, 4 types of 8 descriptors,
8 features and 2 feature lanes), ``kw_state`` uses ``KW_CFG_PNR_STATE`` (``KW_CFG_PNR`` with
2 state words), and ``kw_arbiter`` uses ``KW_CFG_PNR_ARBITER`` (``KW_CFG_PNR`` with 4 filter entries,
36,805 cells against 72,570, each channel window taking about 3,200 cells, while the buffers,
play logic and merge of both lines keep their size).

Each unit is elaborated inside ``kw_top`` as for synthesis, then placed, given a clock tree and
routed. ``syn/pnr/report.tcl`` checks the result with OpenRCX parasitics at both corners, against
the constraints of the repository rather than the copy that the flow took at its start. The target
fails on an unrouted net, a router violation, or negative setup or hold slack at either corner,
as the layout requirement states. ``syn/pnr/report.tcl`` also counts and prints the slew and
capacitance violations after detailed routing, but the target does not fail on them.

``make pnr UNIT=<unit> NUM_CORES=<n>`` lays out one unit with n threads, and its reports are in
``<BUILD_DIR>/pnr/<unit>/``. ``PNR_RESUME=1`` continues a stopped layout after its last finished
stage. That is sound only when no setting in ``syn/config.mk`` has changed, because ORFS does not
see such a change (it does redo the stages after a changed ``syn/kw.sdc``).

Constraints
~~~~~~~~~~~

Port delays are taken from the clock arrival at one of the unit's own flops, so that after clock
tree synthesis the registers beyond the ports see the insertion delay of the unit at each corner,
as they would on a balanced clock tree. ``syn/kw.sdc`` sets a minimum input delay of 20 ps and a
minimum output delay of -20 ps, which is a 20 ps hold requirement at the port.

The clock uncertainty is 50 ps for setup and 25 ps for hold. A hold check launches and captures on
the same edge, so the period jitter in the setup figure does not apply, and with propagated clocks
the skew inside a unit is already in the analysis. The 25 ps covers the skew to a far register on
another unit's clock tree and on-chip variation. Before commit 2ee5bea hold took the whole 50 ps,
and the layout rows signed off then say so.

The node to tree crossing is split 1,780 ps (``kw_node``) to 1,000 ps (``kw_tree``). The worst path
of ``kw_node`` starts at the context id of ``slot_i`` and needs about 1,380 ps to ``dirs_o`` after
clock tree synthesis at the reduced layout build, while ``kw_tree`` needs about 480 ps after
``dirs_i`` before placement at the shipped size.

Layout settings
~~~~~~~~~~~~~~~

The settings are made in ``syn/config.mk``, which gives the reason for each unit value, or in the
script that the table names. The flow does not repair hold after detailed routing, because a repair
tried on a copy of a routed ``kw_state`` layout broke its detailed route (over 500,000 violations in
the first pass).

.. list-table::
   :header-rows: 1

   * - Setting
     - Units and value
     - Reason
   * - Utilization (``CORE_UTILIZATION``)
     - 40 by default, 20 for ``kw_msgsplit`` and ``kw_ctx``, 25 for ``kw_ingress``, ``kw_instcam``
       and ``kw_extract``, 25 for ``kw_state``
     - A unit with many ports for its logic needs a die edge that holds every pin at the placer's
       spacing. ``kw_instcam`` and ``kw_extract`` also need spare routing tracks, as below. At
       ``KW_CFG_PNR_STATE`` the cells of ``kw_state`` take about 5,750 um2, and its columns of four
       RAM tiles (140 um) set the core height, which 35% did not give.
   * - Placement density (``PLACE_DENSITY``) and global route layer adjustment
       (``KW_LAYER_ADJUSTMENT``, ``syn/pnr/fastroute.tcl``)
     - 0.60 and 0.25 by default, 0.45 and 0.40 for ``kw_instcam`` and ``kw_extract``
     - At utilization 40, density 0.60 and an adjustment of 0.25 these two units left 813 and
       1,627 detailed route violations after more than three hours, with every allowed M2 track
       full in 6 to 9% of their gcells. Their wiring comes from the logic. In ``kw_instcam`` the
       commit key, lookup key and key readback buses cross the whole entry array, and in
       ``kw_extract`` the E3 field gather from the 32-byte window takes half of the wire.
   * - Repair margins (``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``)
     - 20 ps for setup, 10 ps for hold, 0 ps for hold in ``kw_state``
     - In ``kw_state`` about 4,000 endpoints are within 10 ps of hold after clock tree synthesis,
       and a 10 ps margin makes the first repair pass visit each of them while the port paths that
       need a second pass wait.
   * - Buffer cap of the repair (``syn/pnr/repair.tcl``)
     - as many buffers as the unit has instances
     - Every port that reaches a flop through no logic needs hold buffers of its own, and
       ``kw_ingress`` has about 3,000 such ports for about 11,000 instances.
   * - Hold check after global route (``syn/pnr/post_grt.tcl``, ``KW_POST_GRT_HOLD_FLOOR``,
       ``KW_POST_GRT_HOLD_MARGIN``)
     - floor 0 and margin 10 ps by default, floor 20 ps and margin 30 ps in ``kw_state``, floor
       15 ps and margin 25 ps in ``kw_node``
     - While the worst endpoint is under the floor with global route parasitics, hold is repaired
       to the margin and the changed nets are routed again, at most three times. The incremental route after the repair of the flow can move hold by 20 ps or more near the
       RAM tiles, and the extracted parasitics of sign-off take up to 15 ps of the margin left
       with global route parasitics. ``kw_state`` lost that much on paths into its RAM tiles and
       from ``ram_read_i``, and ``kw_node`` missed by 0.3 ps on ``readback_o``. A floor of 15 ps on
       ``kw_ingress`` added 3,500 hold buffers and stopped global route on congestion, so the
       other units keep a floor of 0.
   * - Output port hold margin (``KW_PORT_HOLD_MARGIN``, ``syn/pnr/post_grt.tcl``)
     - 25 ps for every unit
     - After the hold check the output ports are repaired once more with the minimum output delay
       lowered by 25 ps, and the changed nets are routed again. ``kw_extract`` lost 15 ps of hold on
       its field outputs to the extracted parasitics. Only the repair sees the lowered delay,
       because the script reads ``syn/kw.sdc`` again after it.
   * - RAM tile channels (``KW_MACRO_CHANNEL``, ``syn/pnr/macros.tcl``)
     - 10 um by default, 20 um for ``kw_state``
     - The tiles are placed as a fixed grid in the middle of the core, with a routing channel on
       the pin side of each column. Each column of four ``kw_state`` tiles brings about 800 M4
       pins onto one edge, and with 10 um channels its detailed route found no path for 19 nets
       next to them.
   * - RAM tile origins on the track grid (``syn/pnr/macros.tcl``)
     - every unit with tiles
     - Every tile pin lies on M4, 48 nm apart from a 12 nm offset, so it is on an M4 track only
       when the tile origin is a multiple of 48 nm. With the origins rounded to the placement rows
       alone every pin was off the tracks, and the detailed route of ``kw_state`` found no path
       for 18 or 19 nets next to the tile pins at either channel width.
   * - Constant propagation into kept blocks (``SYNTH_OPT_HIER``)
     - ``kw_node``
     - ``kw_node`` pads the bins of its features to 32 feature codes with zeros. Mapped without
       those constants, about half of the cells of ``kw_node_tree`` selected and compared constant
       bins, which timing sees as constant and ``repair_design`` skips, so about 2,300 pins stayed
       over the slew limit.


Layout results
~~~~~~~~~~~~~~

The figures come from ``make pnr UNIT=<unit> NUM_CORES=<n>`` (lines ``pnr: <unit>: <n> cells`` and
``pnr: <corner> <check> worst slack``), on an 8-core, 23 GB machine shared with other layouts and
simulation builds. Slack is the worst slack with the total negative slack in brackets, in ps.
Cells include the buffers that the flow inserts, and area is that of cells and RAM tiles. Each row
names the RTL commit that it laid out and the hold clock uncertainty of ``syn/kw.sdc`` that it was
signed off with. The rows at 50 ps are of RTL 674f59d and the earlier ``syn/kw.sdc``, which applied
the setup uncertainty to hold as well, and the RTL of those units has not changed since. The rows at
25 ps were laid out from commit 2ee5bea, whose RTL of these units is that of 8a632a9, and the
``kw_state`` row from commit 486ad58 (the same RTL, with the layout build ``KW_CFG_PNR_STATE`` and
its utilization). Its first attempt at 25 ps did not finish (see `Layout attempts of kw_state`_).
``kw_msgsplit`` and ``kw_arbiter`` were laid out with the second line. The third attempt of
``kw_arbiter`` has the RTL that gives frame places back at their release, which removed the ring
head that the second attempt missed on. Its latest layout has the RTL in which a frame preempted
before is played only after its number was checked and a one-beat frame never preempts, and its
recovery and removal are timed as well. ``kw_csr``, ``kw_ctx`` and ``kw_ingress`` were laid out again
from commit 6765fa4, with the reset mend of ``kw_csr`` and ``kw_ctx``, the second-line changes of
``kw_csr`` and without the false path on the reset of ``kw_ingress``, and their sign-off times
recovery and removal at every asynchronous pin. The detailed route of ``kw_csr`` was stopped once to
free memory and ran again from global route with ``PNR_RESUME=1``, so its time of stages counts
both runs. The times of these four rows are of a machine shared with the other layouts and with
simulation builds.
The detailed route of ``kw_extract`` was stopped once in its second pass to free memory, and
``make pnr UNIT=kw_extract NUM_CORES=6 PNR_RESUME=1`` ran it again from global route, so its time of
stages leaves out the stopped route.

.. list-table:: ``make pnr UNIT=<unit>``
   :header-rows: 1

   * - Unit
     - Build
     - RTL
     - Hold uncertainty
     - Cells
     - Area (um2)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Router violations
     - Time of stages
     - Memory
     - Result
   * - ``kw_msgsplit``
     - ``KW_CFG_PNR``
     - 5676e97
     - 25 ps
     - 3,267
     - 374
     - +152.5
     - +568.7
     - +20.4
     - +10.6
     - 0
     - 7 min
     - 1.9 GB
     - pass
   * - ``kw_arbiter``, first attempt
     - ``KW_CFG_PNR_ARBITER``
     - 0ccfbfd
     - 25 ps
     - 42,138
     - 8,291
     - -42.6 (-198.6)
     - +104.5
     - +40.7
     - -12.1 (-59.6)
     - 0
     - 73 min
     - 14.9 GB
     - fail
   * - ``kw_arbiter``, second attempt
     - ``KW_CFG_PNR_ARBITER``
     - 5676e97
     - 25 ps
     - 44,460
     - 8,462
     - -2.2 (-2.2)
     - +188.0
     - +66.4
     - +9.1
     - 0
     - 55 min
     - 15.4 GB
     - fail
   * - ``kw_arbiter``, third attempt
     - ``KW_CFG_PNR_ARBITER``
     - b562638
     - 25 ps
     - 43,806
     - 8,418
     - +12.6
     - +194.5
     - +67.4
     - +16.1
     - 0
     - 119 min
     - 14.6 GB
     - pass
   * - ``kw_arbiter``, with the play and runt rules
     - ``KW_CFG_PNR_ARBITER``
     - 4d9123d
     - 25 ps
     - 42,982
     - 8,322
     - +34.2
     - +204.4
     - +49.6
     - +12.4
     - 0
     - 57 min
     - 15.7 GB
     - pass
   * - ``kw_ctx``
     - ``KW_CFG_PNR``
     - 6765fa4
     - 25 ps
     - 6,455
     - 816
     - +1,511.5
     - +1,869.7
     - +31.1
     - +8.3
     - 0
     - 35 min
     - 3.5 GB
     - pass

   * - ``kw_node``
     - ``KW_CFG_PNR_REDUCED``
     - 674f59d
     - 50 ps
     - 19,173
     - 2,246
     - +164.3
     - +670.6
     - +91.3
     - +13.7
     - 0
     - 59 min
     - 5.6 GB
     - pass
   * - ``kw_tree``
     - ``KW_CFG_PNR_REDUCED``
     - 674f59d
     - 50 ps
     - 20,749
     - 2,531
     - +328.9
     - +665.7
     - +54.3
     - +4.6
     - 0
     - 97 min
     - 6.0 GB
     - pass
   * - ``kw_feature``
     - ``KW_CFG_PNR_REDUCED``
     - 674f59d
     - 50 ps
     - 25,924
     - 2,875
     - +767.5
     - +1,545.9
     - +49.3
     - +6.7
     - 0
     - 86 min
     - 6.7 GB
     - pass
   * - ``kw_binner``
     - ``KW_CFG_PNR_REDUCED``
     - 674f59d
     - 50 ps
     - 25,269
     - 2,872
     - +600.5
     - +1,401.6
     - +63.4
     - +14.1
     - 0
     - 170 min
     - 6.6 GB
     - pass
   * - ``kw_csr``
     - ``KW_CFG_PNR``
     - 6765fa4
     - 25 ps
     - 40,629
     - 5,170
     - +728.3
     - +1,519.2
     - +48.6
     - +9.8
     - 0
     - 88 min
     - 11.8 GB
     - pass

   * - ``kw_instcam``
     - ``KW_CFG_PNR_REDUCED``
     - 674f59d
     - 50 ps
     - 34,988
     - 4,592
     - +153.1
     - +730.3
     - +47.8
     - +6.6
     - 0
     - 57 min
     - 13.2 GB
     - pass
   * - ``kw_ingress``
     - ``KW_CFG_PNR``
     - 6765fa4
     - 25 ps
     - 12,490
     - 1,755
     - +315.3
     - +877.6
     - +17.0
     - +3.3
     - 0
     - 60 min
     - 5.2 GB
     - pass

   * - ``kw_extract``
     - ``KW_CFG_PNR_REDUCED``
     - 2ee5bea
     - 25 ps
     - 37,477
     - 4,213
     - +507.1
     - +1,389.2
     - +29.8
     - +8.0
     - 0
     - 62 min
     - 13.9 GB
     - pass
   * - ``kw_align``
     - ``KW_CFG_PNR``
     - 2ee5bea
     - 25 ps
     - 23,906
     - 3,187
     - +578.4
     - +724.3
     - +20.8
     - +6.7
     - 0
     - 117 min
     - 7.2 GB
     - pass
   * - ``kw_state``
     - ``KW_CFG_PNR_STATE``
     - 8a632a9
     - 25 ps
     - 29,627
     - 6,098
     - +165.5
     - +490.5
     - +28.8
     - +16.3
     - 0
     - 65 min
     - 13.0 GB
     - pass

Time of stages is the sum of the stage logs. For ``kw_binner`` and ``kw_instcam`` it includes a
detailed route that the kernel stopped for memory, after which ``make pnr PNR_RESUME=1`` continued
from global route.

At the fast corner the layouts at 25 ps end with 2.3 to 16.3 ps of hold slack and those at 50 ps
with 4.6 to 18.4 ps. The hold repair stops at its margin with the global route parasitics, and the
extracted parasitics of sign-off take part of that margin. With 25 ps of hold uncertainty the repair
finds far fewer endpoints: ``kw_ctx``, ``kw_ingress``, ``kw_align`` and ``kw_extract`` needed no
pass of the hold check after global route, where ``kw_ingress`` needed a change of floor and
utilization at 50 ps. ``kw_state``, with its floor of 20 ps, needed two passes.
No sign-off at 25 ps found a pin over the slew or capacitance limit.

Layout attempts of kw_state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit now has a passing layout, and each gets two attempts. ``kw_state`` passed at its
second attempt at 25 ps.

The first attempt laid out RTL 8a632a9 at ``KW_CFG_PNR`` (``make pnr UNIT=kw_state
NUM_CORES=4``). It repaired hold after global route in one pass over 3,980 endpoints in 48 minutes,
from +0.9 ps to +29.9 ps, with +114.9 ps of setup. Its detailed route then stopped at 20% of its
first pass with ``Error: out of memory``, at 20.6 GB, against the 20 GB cap that ``make pnr`` sets
with ``SYNTH_MEMORY_KB``. Resumed from global route with a cap of 23.5 GB (``PNR_RESUME=1
SYNTH_MEMORY_KB=23500000``), it stopped in the same way at 10% of its first pass, at 23.1 GB. At
that build the unit had 88,132 cells after synthesis and 18,097 um2 of cells and macros after
global route (11,359 um2 for the layout of an RTL before the pending-write buffer), because the
buffer holds 16 rows of 512 bits in flops with a 16-to-1 multiplexer per state word.

The second attempt laid out the same RTL at ``KW_CFG_PNR_STATE`` (``make pnr UNIT=kw_state
NUM_CORES=6``), after the first try at that build stopped at macro placement because the columns of
RAM tiles did not fit a core at 35% utilization. It passed in 65 minutes at up to 13.0 GB (see
`Layout results`_). The hold check after global route took two passes (1,309 endpoints, then
+29.8 ps), and the detailed route ended with 0 violations after 4 passes. Two attempts on RTL
674f59d at 50 ps did not finish either, and the second of them repaired hold after global route in
two passes and 123 minutes before its detailed route was stopped.

Reduced layout build
~~~~~~~~~~~~~~~~~~~~

The sizes of ``KW_CFG_PNR_REDUCED`` were chosen from trial syntheses of the six units at smaller
builds of the configuration struct, so that each falls under 40,000 cells. The table gives ORFS
synthesis cell counts at both layout builds. The ``kw_extract``, ``kw_instcam`` and ``kw_feature``
figures at ``KW_CFG_PNR`` are those of ``make synth-unit`` at the shipped size, which is the same
build for these units, because ``KW_CFG_PNR`` changes only trees and comparators. The other figures
come from trial syntheses with ``scripts/orfs.sh synth`` and from the synthesis step of
``make pnr UNIT=<unit>``, and which of the two gave each figure is not recorded.

At the reduced build the carry-save sum of ``kw_tree`` and the context select of ``kw_node`` are
far smaller than at the shipped size, so their layout says little about stage edges E7 and E8,
which rest on the synthesis figures.

``KW_CFG_PNR_STATE`` keeps every size of ``KW_CFG_PNR`` but the state words, 2 instead of 8, which
takes ``kw_state`` from 88,132 to 26,262 cells in the synthesis step of ``make pnr``. Each state word
has its own head pointer copy, write row multiplexer, forwarding select and RAM columns, so the
layout keeps every path of the unit and the load of each of those registers (the head pointer
copies drive 1,186 and 1,025 loads, against 1,025 to 1,184 at the shipped size). The ports that fan
out to every word do not keep their load: ``slot_i`` and ``readback_i`` drive 449 and 448 loads at
this build against 1,793 and 1,792 at the shipped size, and those nets are timed only before
placement, by ``make synth-unit UNIT=kw_state``.

.. list-table:: ORFS synthesis cell counts
   :header-rows: 1

   * - Unit
     - ``KW_CFG_PNR``
     - ``KW_CFG_PNR_REDUCED``
   * - ``kw_extract``
     - 97,889 (an earlier RTL)
     - 36,865
   * - ``kw_instcam``
     - 118,714
     - 30,140
   * - ``kw_feature``
     - 138,265 (before its rewrite into lanes)
     - 23,890
   * - ``kw_binner``
     - not synthesized (1,399,247 at the shipped size)
     - 19,479
   * - ``kw_node``
     - 271,391 (before constants were propagated into ``kw_node_tree``)
     - 16,688
   * - ``kw_tree``
     - not synthesized (503,284 at the shipped size)
     - 17,009

Front-end crossings
~~~~~~~~~~~~~~~~~~~

``split_t.current`` passes the ``kw_ingress`` capture flops through ``kw_msgsplit`` without logic,
and the payload end (``beat_end_t``) is split 1,400 ps (``kw_ingress``), 400 ps (the line select
and cut of ``kw_arbiter``) and 980 ps (``kw_msgsplit``). ``kw_ingress`` and ``kw_msgsplit`` meet
their sides after layout, and so does ``kw_arbiter`` on this path (+28.3 ps) in its second layout,
which missed on another path, and in its third, which passes. At 300 ps for ``kw_arbiter`` and 1,080 ps for ``kw_msgsplit`` the
first layout of ``kw_arbiter`` missed by 42.6 ps here, so 100 ps moved from ``kw_msgsplit``, whose
layout kept 152.5 ps. The wire between unit floorplans is only in the budgets, and the front-end
units have been timed together (``kw_front``) only before placement. The ``valid`` and ``start`` fields of ``beat_t`` pass one AND
gate after their flops and are budgeted as registered.
