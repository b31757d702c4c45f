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

The figures come from ``make synth-unit UNIT=<unit>`` runs of every unit on this RTL and these
constraints, one unit at a time with ``NUM_CORES=2`` on a machine shared with layouts and
simulations. ``make synth-unit UNIT=kw_front`` was not run on this RTL.

.. list-table:: ``make synth-unit UNIT=<unit>`` at the shipped size
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Worst setup slack (ps)
     - Note
   * - ``kw_ingress``
     - 7,742
     - 2,097
     - 1,356
     - +524.9
     - -
   * - ``kw_msgsplit``
     - 2,550
     - 258
     - 314
     - +719.1
     - -
   * - ``kw_extract``
     - 95,137
     - 10,092
     - 11,355
     - +643.2
     - 4 key copies
   * - ``kw_instcam``
     - 119,699
     - 17,108
     - 16,155
     - -127.2
     - the ``ram_read_o`` side of the CAM to state RAM crossing, see below
   * - ``kw_state``
     - 88,444
     - 12,859
     - 17,223
     - +181.5
     - 20 RAM tiles and the 16-entry pending-write buffer (this row is from the pending-write RTL;
       the other rows are from the earlier RTL, which left them unchanged)
   * - ``kw_feature``
     - 167,542
     - 20,896
     - 20,936
     - +832.9
     - 32 copies of the map and lanes
   * - ``kw_binner``
     - 1,421,587
     - 73,154
     - 152,721
     - +561.3
     - 32 copies of the bins and tree slot
   * - ``kw_node``
     - 1,091,146
     - 50,636
     - 125,108
     - +503.3
     - -
   * - ``kw_tree``
     - 507,257
     - 69,545
     - 62,820
     - +522.5
     - -
   * - ``kw_align``
     - 22,803
     - 3,856
     - 3,052
     - +711.5
     - -
   * - ``kw_ctx``
     - 4,903
     - 544
     - 690
     - +1,666.1
     - -
   * - ``kw_csr``
     - 16,082
     - 2,950
     - 2,326
     - +1,468.4
     - 4 commit copies

``kw_instcam`` misses before placement on its side of the CAM to state RAM crossing. Its output
gate is an unsized x1 cell, and ``syn/kw.sdc`` now loads ``ram_read_o`` with the 93.7 fF of the
20 RAM address pins that it drives in ``kw_state``. Before these loads the side had +508.4 ps with
3 fF. Layout sizes that gate, but ``kw_instcam`` has not been laid out at these constraints.

Stage edges
~~~~~~~~~~~

The table gives, for each stage edge, the worst setup slack of the paths that end there, from the
same ``make synth-unit`` runs (``scripts/synth_table.py`` over all twelve units).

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
     - ``kw_feature``, field minus offset (``kw_state`` +1,324.9 with the forwarding from the
       pending-write buffer)
   * - E5
     - +890.7
     - ``kw_feature``, feature values. The ``kw_binner`` comparator lane selects have +1,606.0
   * - E6
     - +561.3
     - ``kw_binner``, the per-tree copies of the bins (``kw_state`` pending-write buffer +1,806.9)
   * - E7
     - +503.3
     - ``kw_node`` side of the node to tree crossing (``dirs_t``, 1,780 ps). The ``kw_tree`` side
       (1,000 ps, through the leaf select to the leaf registers) has +522.5 and the node banks
       +1,487.7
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
written without attributes (checked for ``kw_state``, ``kw_msgsplit``, ``kw_align`` and
``kw_ingress`` at ``KW_CFG_PNR``). At ``KW_CFG_PNR`` the four commit copies of ``kw_csr`` add 225
flops after synthesis, as they should.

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

The table comes from ``make fanout`` on this RTL, after ``make synth-unit`` of every unit. The
target fails, because 26,361 drivers at the shipped build drive more loads than their signal does
at the layout build.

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

``make gls`` synthesizes the whole ``kw_top`` at ``KW_CFG_SMALL`` with ORFS, runs ``smoke`` and
``random`` seed 1 on its netlist in Verilator, and resets the netlist from unknown state in Icarus.
In its last run, on this RTL and testbench, the netlist had 607,082 cells, 58,786 flops and 20 RAM
tiles, with +582.3 ps of setup slack before placement at the slow corner. The whole block is
synthesized by ORFS from the RTL, not through ``scripts/extract_unit.tcl``, so synthesis merges the
register copies there, which changes no function. Both tests passed, with every record compared
bit for bit at L = 10 and spread 0 (762 records of 929 messages in ``random``). In Icarus 11 of
the 14 valid, ready and response bits are unknown before reset. All 14 are known and at their
specified values from the fall of ``rst_n`` through 200 idle cycles after its rise, with the data
inputs at zero and again unknown. The run took 35 minutes of synthesis, 11 minutes of flattening
and 35 minutes of Verilator build, at up to 7.2 GB, on a machine shared with layouts and a CI run.
At ``KW_CFG_PNR`` the whole block would be about 1.2 million cells (an estimate from the
unit synthesis figures), and its flattening and Verilator build would not fit a 23 GB machine.

Layout
------

Layout flow
~~~~~~~~~~~

``make pnr`` lays out each unit on its own with the stock ORFS flow, from one configuration
(``syn/config.mk``) and one set of constraints (``syn/kw.sdc``). The whole block is far past 40,000
cells at every build that the testbench runs (609,055 cells at ``KW_CFG_SMALL``, from
``make gls``), so it is laid out unit by unit. Six units use the layout build ``KW_CFG_PNR``
(8 trees, 256 comparators and the shipped size of everything else). The six that pass 40,000 cells
at that build (``kw_extract``, ``kw_instcam``, ``kw_feature``, ``kw_binner``, ``kw_node`` and
``kw_tree``) use the reduced layout build ``KW_CFG_PNR_REDUCED`` (1 tree, 32 comparators,
64 instruments, 4 types of 8 descriptors, 8 features and 2 feature lanes), which brings each of
them under 40,000 cells (see `Reduced layout build`_).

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

Port delays are taken from the clock arrival at one of the unit's own flops, so that after clock
tree synthesis the registers beyond the ports see the insertion delay of the unit at each corner,
as they would on a balanced clock tree. ``syn/kw.sdc`` sets a minimum input delay of 20 ps and a
minimum output delay of -20 ps, which is a 20 ps hold requirement at the port, and it applies the
whole 50 ps clock uncertainty to hold as well as to setup.

Layout settings
~~~~~~~~~~~~~~~

The settings are made in ``syn/config.mk``, which gives the reason for each unit value, or in the
script that the table names.

.. list-table::
   :header-rows: 1

   * - Setting
     - Units and value
     - Reason
   * - Utilization (``CORE_UTILIZATION``)
     - 40 by default, 20 for ``kw_msgsplit`` and ``kw_ctx``, 30 for ``kw_ingress``, 35 for
       ``kw_state``, 25 for ``kw_instcam`` and ``kw_extract``
     - A unit with many ports for its logic needs a die edge that holds every pin. The two
       congested units need spare tracks (see `Routing congestion`_).
   * - Placement density (``PLACE_DENSITY``)
     - 0.60 by default, 0.45 for ``kw_instcam`` and ``kw_extract``
     - Spare tracks for detailed routing in the two congested units.
   * - Global route layer adjustment (``KW_LAYER_ADJUSTMENT``, ``syn/pnr/fastroute.tcl``)
     - 0.25 by default, 0.40 for ``kw_instcam`` and ``kw_extract``
     - Global route derates every layer, to leave the detailed router spare tracks.
   * - Repair margins (``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``)
     - 20 ps for setup, 10 ps for hold, 0 ps for hold in ``kw_state``
     - In ``kw_state`` a 10 ps margin makes the first hold repair pass visit about 4,000
       endpoints one buffer at a time, and the port paths that need a second pass wait behind
       them.
   * - Buffer cap of the repair (``syn/pnr/repair.tcl``)
     - as many buffers as the unit has instances
     - Every port that reaches a flop through no logic needs hold buffers of its own.
   * - Hold check after global route (``syn/pnr/post_grt.tcl``, ``KW_POST_GRT_HOLD_MARGIN``)
     - every unit, 10 ps
     - The incremental route after the repair of the flow can move hold by 20 ps or more near the
       RAM tiles. While any endpoint is negative with global route parasitics, hold is repaired
       to 10 ps and the changed nets are routed again, at most three times.
   * - Output port hold margin (``KW_PORT_HOLD_MARGIN``, ``syn/pnr/post_grt.tcl``)
     - 0 by default, 25 ps for ``kw_extract``
     - After the hold check, the output ports are repaired once more with the minimum output
       delay of every output lowered by 25 ps, and the changed nets are routed again. The script
       then reads ``syn/kw.sdc`` again, so the later stages and sign-off use the constraints of
       the repository. It closed the hold miss of ``kw_extract`` (see `kw_extract`_).
   * - RAM tile channels (``KW_MACRO_CHANNEL``, ``syn/pnr/macros.tcl``)
     - 10 um by default, 20 um for ``kw_state``
     - The 20 RAM tiles of ``kw_state`` are placed as a fixed grid in the middle of the core, with
       a routing channel on the pin side of each column. At 10 um the detailed route of
       ``kw_state`` found no path for 19 nets, and at 20 um for 18 (see `kw_state`_).
   * - Constant propagation into kept blocks (``SYNTH_OPT_HIER``)
     - ``kw_node``
     - Without it about half of the cells of ``kw_node_tree`` selected and compared constant bins
       (see `kw_node`_).

Layouts of the release round
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit was laid out again on the RTL of commit 674f59d with the current ``syn/kw.sdc``, from
``make pnr UNIT=<unit> NUM_CORES=<n>`` (1 to 4 threads) on an 8-core, 23 GB machine that ran up to
six layouts and the simulation builds of other work at once. Every output port is repaired once
more after global route with a minimum output delay 25 ps below that of ``syn/kw.sdc``
(``KW_PORT_HOLD_MARGIN``). ``kw_state`` is repaired after global route whenever its worst hold slack
is under 20 ps, to 30 ps, and ``kw_node`` under 15 ps, to 25 ps. The other units are repaired only
on negative hold, to 10 ps.

.. list-table:: ``make pnr UNIT=<unit>`` of the release round
   :header-rows: 1

   * - Unit
     - Build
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
     - 4,157
     - 433
     - +453.2
     - +937.4
     - +67.5
     - +18.4
     - 0
     - 9 min
     - 1.9 GB
     - pass
   * - ``kw_ctx``
     - ``KW_CFG_PNR``
     - 7,801
     - 904
     - +1,274.4
     - +1,774.0
     - +68.8
     - +11.8
     - 0
     - 68 min
     - 2.9 GB
     - pass
   * - ``kw_node``
     - ``KW_CFG_PNR_REDUCED``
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
     - 25,250
     - 2,994
     - +1,367.0
     - +1,762.6
     - +54.5
     - +4.6
     - 0
     - 144 min
     - 6.3 GB
     - pass
   * - ``kw_instcam``
     - ``KW_CFG_PNR_REDUCED``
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
   * - ``kw_extract``
     - ``KW_CFG_PNR_REDUCED``
     - 40,770
     - 4,453
     - +479.3
     - +1,378.5
     - +54.8
     - -1.2 (-1.2)
     - 0
     - 199 min
     - 12.8 GB
     - miss: hold at BC
   * - ``kw_align``
     - ``KW_CFG_PNR``
     - 27,698
     - 3,463
     - +557.9
     - +714.1
     - +43.5
     - -0.5 (-0.5)
     - 0
     - 82 min
     - 7.5 GB
     - miss: hold at BC
   * - ``kw_ingress``
     - ``KW_CFG_PNR``
     - 17,311
     - 2,112
     - +314.9
     - +884.0
     - +16.8
     - -7.1 (-28.0)
     - 0
     - 137 min
     - 5.7 GB
     - miss: hold at BC

Time of stages is the sum of the stage logs; for ``kw_binner`` and ``kw_instcam`` it includes the
detailed route that the kernel killed for memory, after which ``make pnr PNR_RESUME=1`` continued
from global route. ``kw_instcam`` closes its side of the CAM to state RAM crossing after layout
with the load of the 20 RAM address pins in ``syn/kw.sdc`` (+153.1 ps setup at WC), which its
``make synth-unit`` netlist missed by 127.2 ps with an unsized output gate.

* ``kw_ingress``: the first attempt ran the hold repair after global route with a floor of 15 ps for
  every unit. It found 2,523 endpoints under 25 ps with a worst slack of +10.0 ps, inserted 3,500
  hold buffers (12.5% more area) and stopped in the incremental global route on congestion
  (``GRT-0232``). The floor is now 0 for every unit except ``kw_state`` and ``kw_node``, and
  ``kw_ingress`` runs at a utilization of 25. The second attempt (in the table) misses hold at the
  fast corner by 7.1 ps, which ends its two attempts.
* ``kw_extract`` and ``kw_align`` miss hold at the fast corner by 1.2 and 0.5 ps on their first
  attempt of this round. No second attempt was run.
* ``kw_state``: the second attempt of this round. Its repair after global route took two passes and
  123 minutes (-15.8 ps, then +26.6 ps over 6,263 endpoints), and left +101.3 ps of setup slack. Its
  detailed route was run again from global route and had not finished when this page was written,
  so ``kw_state`` has no layout on this RTL.

Layout results
~~~~~~~~~~~~~~

The figures come from ``make pnr UNIT=<unit> NUM_CORES=<n>`` runs. Slack is the worst slack with
the total negative slack in brackets, in ps. Cells include the buffers that the flow inserts, and
area is that of cells and RAM tiles. The layouts of this round ran on this RTL, at ``NUM_CORES=2``
(``kw_state`` 4) on an 8-core machine shared with other layouts, syntheses, simulations and a
gate-level run, and were signed off against the current ``syn/kw.sdc``. The stages of ``kw_state``
ran with the constraints of the earlier round, and only its sign-off was run again with the
current ones (see `kw_state`_). The ``kw_ctx`` layout ran with the output loads of ``syn/kw.sdc``
before they were set from the shipped fan-out data, and its sign-off was run again with the current
ones, with the same slacks.

.. list-table:: ``make pnr UNIT=<unit>`` of this round
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Router violations
     - Time
     - Memory
     - Result
   * - ``kw_ctx``
     - ``KW_CFG_PNR``
     - 7,094
     - 851
     - +1,347.8 (0)
     - +1,793.5 (0)
     - +37.3 (0)
     - +3.3 (0)
     - 0
     - 32 min
     - 2.5 GB
     - pass
   * - ``kw_node``
     - ``KW_CFG_PNR_REDUCED``
     - 17,515
     - 2,126
     - +163.5 (0)
     - +679.2 (0)
     - +66.0 (0)
     - -0.3 (-0.3)
     - 0
     - 66 min
     - 4.9 GB
     - miss by 0.3 ps of hold at the fast corner, on the output ``readback_o[36]``
   * - ``kw_tree``
     - ``KW_CFG_PNR_REDUCED``
     - 20,623
     - 2,522
     - +326.1 (0)
     - +661.6 (0)
     - +54.3 (0)
     - +5.7 (0)
     - 0
     - 102 min
     - 6.4 GB
     - pass
   * - ``kw_state``
     - ``KW_CFG_PNR``
     - 46,040
     - 11,359
     - +216.5 (0)
     - +483.3 (0)
     - +15.8 (0)
     - -5.0 (-33.9)
     - 0
     - 122 min
     - 17.1 GB
     - miss by 5.0 ps of hold at the fast corner (sixth attempt, tiles on the track grid)

The table below gives the layouts of the earlier round. They ran with the earlier constraints
(every input driven ideally and every output loaded with 3 fF), and none of them was signed off
against the current ones. The RTL of ``kw_csr``, ``kw_feature``, ``kw_binner``, ``kw_tree``,
``kw_instcam``, ``kw_extract``, ``kw_ctx`` and ``kw_node`` has changed since, so their rows are not
current, and the rows of ``kw_msgsplit``, ``kw_ingress`` and ``kw_align`` are current for the RTL
but not for the constraints. The layouts of ``kw_binner``, ``kw_csr`` and ``kw_feature`` of this
round were started and stopped before detailed routing to free the memory of the machine.

The ``kw_msgsplit``, ``kw_ctx``, ``kw_ingress``, ``kw_csr``, ``kw_align`` and ``kw_feature`` runs
and the earlier attempts of ``kw_state`` predate the hold check after global route, which acts
only where hold is negative after global route. They also predate the split of the node to tree
crossing in ``syn/kw.sdc``, which does not touch their ports. The ``kw_csr`` row comes from a run
on the same ``kw_csr`` RTL and flow settings, made before the front-end constraints of
``syn/kw.sdc`` changed, which do not apply to its ports.

The ``kw_state`` row comes from its fifth attempt, with the 20 um channels of ``syn/config.mk``.

.. list-table:: ``make pnr UNIT=<unit>`` of the earlier round
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Router violations
     - Time
     - Memory
     - Result
   * - ``kw_msgsplit``
     - ``KW_CFG_PNR``
     - 3,832
     - 409
     - +485.2 (0)
     - +950.8 (0)
     - +45.8 (0)
     - +5.5 (0)
     - 0
     - 29 min
     - 1.9 GB
     - pass
   * - ``kw_ctx``
     - ``KW_CFG_PNR``
     - 6,921
     - 827
     - +1,268.9 (0)
     - +1,775.5 (0)
     - +52.5 (0)
     - +5.3 (0)
     - 0
     - 49 min
     - 3.0 GB
     - pass
   * - ``kw_ingress``
     - ``KW_CFG_PNR``
     - 16,943
     - 2,079
     - +332.3 (0)
     - +884.3 (0)
     - +51.5 (0)
     - +3.8 (0)
     - 0
     - 112 min
     - 4.4 GB
     - pass
   * - ``kw_csr``
     - ``KW_CFG_PNR``
     - 22,100
     - 2,690
     - +1,296.4 (0)
     - +1,770.9 (0)
     - +53.3 (0)
     - +6.2 (0)
     - 0
     - 124 min
     - 6.7 GB
     - pass, from an earlier run on the same RTL and settings
   * - ``kw_align``
     - ``KW_CFG_PNR``
     - 27,753
     - 3,467
     - +547.4 (0)
     - +707.5 (0)
     - +47.8 (0)
     - +4.7 (0)
     - 0
     - 144 min
     - 6.8 GB
     - pass
   * - ``kw_feature``
     - ``KW_CFG_PNR_REDUCED``
     - 26,279
     - 2,899
     - +794.4 (0)
     - +1,561.5 (0)
     - +37.7 (0)
     - +4.8 (0)
     - 0
     - 156 min
     - 6.3 GB
     - pass
   * - ``kw_binner``
     - ``KW_CFG_PNR_REDUCED``
     - 22,151
     - 2,597
     - +569.5 (0)
     - +1,371.1 (0)
     - +38.3 (0)
     - +2.0 (0)
     - 0
     - 120 min
     - 6.6 GB
     - pass
   * - ``kw_tree``
     - ``KW_CFG_PNR_REDUCED``
     - 19,954
     - 2,444
     - +299.2 (0)
     - +651.7 (0)
     - +56.4 (0)
     - +5.1 (0)
     - 0
     - 108 min
     - 6.1 GB
     - pass, laid out with the earlier even split of ``dirs_t`` (+689.2 and +1,041.7 ps setup
       then) and signed off again against the current split
   * - ``kw_instcam``
     - ``KW_CFG_PNR_REDUCED``
     - 34,545
     - 4,544
     - +253.1 (0)
     - +754.8 (0)
     - +48.0 (0)
     - +5.1 (0)
     - 0
     - 195 min
     - 11.5 GB
     - pass (third attempt, utilization 25, density 0.45, layer adjustment 0.40)
   * - ``kw_extract``
     - ``KW_CFG_PNR_REDUCED``
     - 41,450
     - 4,518
     - +441.3 (0)
     - +1,334.6 (0)
     - +52.9 (0)
     - +2.7 (0)
     - 0
     - 125 min of stages, 159 min in all
     - 13.4 GB
     - pass (third attempt, utilization 25, density 0.45, layer adjustment 0.40, output port
       hold margin 25 ps). The second attempt, without the port margin, missed hold at the fast
       corner by 5.2 ps (total -24.9 ps)
   * - ``kw_state``
     - ``KW_CFG_PNR``
     - 49,518 at global route, before the hold check
     - 11,294 before the hold check
     - +186.7 (0) at global route, worst of both corners
     - not reported
     - not reported
     - +7.7 (0) at global route, worst of both corners
     - detailed route stopped by 18 unroutable nets
     - 103 min to global route, 34 min of detailed routing
     - 14.1 GB
     - miss (fifth attempt, 20 um channels): the detailed router found no path for 18 nets next
       to the pins of one column of RAM tiles. The fourth attempt (10 um channels) had +211.7 ps
       setup and +8.2 ps hold at global route and 19 such nets
   * - ``kw_node``
     - ``KW_CFG_PNR_REDUCED``
     - 17,481
     - 2,128
     - +171.0 (0)
     - +664.1 (0)
     - +49.7 (0)
     - +5.9 (0)
     - 0
     - 111 min
     - 5.4 GB
     - pass (third attempt, constants propagated into ``kw_node_tree``)

Every unit that passes ends with 2.0 to 6.2 ps of hold slack at the fast corner, below the 10 ps
that the repair aims for, because the OpenRCX parasitics of sign-off take about half of the margin.
In ``kw_extract`` they took all of it on the output ports until those were given 25 ps more (see
`kw_extract`_).
The hold repair adds 1,000 to 7,000 buffers per unit, nearly all on paths from a port to a flop or
from a flop to a port through no logic. ``syn/kw.sdc`` takes the port-delay reference from the
first flop of the unit by name, which in ``kw_state`` arrived 27 ps earlier than the endpoint flop.
A hold uncertainty of its own, with a written reason, would cut the buffers, and it has not been
tried. Every unit that passes has no slew or capacitance violation at sign-off.

kw_binner and kw_tree
~~~~~~~~~~~~~~~~~~~~~

``kw_binner`` and ``kw_tree`` ran through in one ``make pnr`` each. Their make runs reported a
failure after the sign-off had passed, because ``scripts/orfs.sh`` was changed while they ran and
bash read the changed file at the old offset. ``kw_tree`` was then signed off again against the
current constraints with the sign-off step of ``make pnr`` (``syn/pnr/report.tcl`` on the routed
database).

Routing congestion
~~~~~~~~~~~~~~~~~~

``kw_instcam`` and ``kw_extract`` did not finish detailed routing in their earlier attempts at
utilization 40, density 0.60 and the default layer adjustment of 0.25. Their violations fell on
every pass, but 813 and 1,627 were left after more than three hours. Global route had no overflow,
but it filled every allowed M2 track in 6 to 9% of the gcells.

The wiring comes from the logic rather than from one region. In ``kw_instcam`` the 64 key flops of
each entry sit together while every key bit reaches all entries, so the commit key and entry
selects (26% of the global route wire), the lookup key (17%) and the key readback multiplexer (23%)
cross the whole array, against 10% for the compare. In ``kw_extract`` the E3 field gather, 64 byte
multiplexers of 32 inputs fed by the 256-bit window, takes 55% of the wire, and the densest gcells
are at the west edge where the window enters. 77% of the violations of the first detailed route
pass in ``kw_instcam`` are on M2, mostly end-of-line spacing next to cell pins. The M2 figures and
these shares were measured by hand with OpenROAD on the global route databases and detailed route
reports of these layouts, outside the make targets.

With utilization 25, density 0.45 and a layer adjustment of 0.40 both units routed.

.. list-table:: Detailed route violations after each pass, ``make pnr UNIT=<unit>``
   :header-rows: 1

   * - Unit
     - Utilization, density, layer adjustment
     - Violations after each pass
     - Result
   * - ``kw_instcam``, earlier attempts
     - 40, 0.60, 0.25
     - falling on every pass, 813 left after more than three hours
     - stopped
   * - ``kw_instcam``, third attempt
     - 25, 0.45, 0.40
     - 6,813, 810, 356, 2, 0
     - pass
   * - ``kw_extract``, earlier attempts
     - 40, 0.60, 0.25
     - falling on every pass, 1,627 left after more than three hours
     - stopped
   * - ``kw_extract``, second attempt
     - 25, 0.45, 0.40
     - 9,168, 1,219, 624, 8, 0
     - hold miss at the fast corner
   * - ``kw_extract``, third attempt
     - 25, 0.45, 0.40, output port hold margin 25 ps
     - 9,173, 1,073, 653, 17, 0
     - pass

kw_extract
~~~~~~~~~~

The second attempt of ``kw_extract`` routed with no violation and met setup, but missed hold at
the fast corner after sign-off by 5.2 ps (total -24.9 ps). The failing paths run from the
``field_o`` flops through an inverter and the output buffer to the ``field_o`` ports, against the
20 ps hold requirement at the port and the 50 ps clock uncertainty. The hold repair of the flow
left them at its 10 ps margin with global route parasitics, and the OpenRCX parasitics of sign-off
took at least 15 ps of that. Its detailed route was paused twice, for about 17 minutes each, to
keep three detailed routes within the memory of the machine.

``syn/config.mk`` now sets ``KW_PORT_HOLD_MARGIN`` to 25 for ``kw_extract``, so its output ports
are repaired once more at global route with the minimum output delay lowered by 25 ps. In the
third attempt (``make pnr UNIT=kw_extract NUM_CORES=4``) that repair found 673 of the 911 outputs
short of the lowered requirement, at worst by 15.0 ps, and inserted 673 buffers. With the
constraints of ``syn/kw.sdc`` read again, hold was +10.1 ps and setup +398.4 ps at global route.
The detailed route took 71 minutes and ended with no violation, and sign-off gave +2.7 ps of hold
at the fast corner. The first start of this attempt stopped at global route, because the step read
``SDC_FILE``, which ORFS passes to synthesis only. The step now reads ``KW_SDC_FILE``, and the
layout was resumed from its clock tree (``make pnr UNIT=kw_extract NUM_CORES=4 PNR_RESUME=1``),
which only the global route step and the stages after it depend on.

kw_state
~~~~~~~~

``kw_state`` repairs hold after clock tree synthesis to zero slack. At global route the repair of
the flow ends at +0.03 ps, but the incremental route after it leaves RAM write pins at -23.4 ps at
the fast corner (``pending_words_q[333]`` to the ``wdata_in[13]`` pin of a tile). The check after
global route repairs hold with the global route parasitics to the usual 10 ps margin and routes the
changed nets again.

.. list-table:: Hold check after global route, fourth attempt of ``make pnr UNIT=kw_state``
   :header-rows: 1

   * - Pass
     - Worst hold slack before the pass (ps)
   * - 1
     - -23.4
   * - 2
     - -8.3
   * - 3
     - -2.9
   * - after the third
     - +8.2

After the check the setup slack was +211.7 ps, and 6 pins were over the slew limit. The fourth
attempt repeated these figures of an earlier attempt exactly, and its check took 44 minutes.

Its detailed route then stopped after 14 minutes with ``DRT-0255``. The maze router found no path
for 19 nets, all in routing boxes at x = 103.7 to 107.7 um. That is the 10 um channel on the pin
side of the grid column that holds the tiles ``u_state_ram.g_row[1].g_column[0]`` to ``[3]``. The
failing pins are their ``wdata_in``, ``wmask_in``, ``rdata_out``, ``waddr_in`` and ``rclk`` pins and
two cells next to them. Each column of four tiles brings about 800 pins, all on M4 on one edge,
into a channel 10 um wide, and the router also warned that no routing track passes through the
centre of at least 1,000 tile pins. The detailed route was run with 5 threads after the layout was
resumed from its global route (``make pnr UNIT=kw_state PNR_RESUME=1``), because the first 2-thread
start of it was stopped to give it the cores of a paused route.

The fifth attempt (``make pnr UNIT=kw_state NUM_CORES=4``) widened every channel to 20 um
(``KW_MACRO_CHANNEL``). It reached global route in 103 minutes with +186.7 ps of setup slack, and
its hold check after global route needed two passes (-8.2 ps, then +7.7 ps, with 2,008 buffers).
The detailed route stopped after 34 minutes with ``DRT-0255`` again, at 14.1 GB. The router found
no path for 18 nets, all in routing boxes at x = 91.8 to 95.8 um, which hold the pin edge of the
column at x = 94.2 um (``u_state_ram.g_row[0].g_column[4]`` to ``[7]``). The wider channel did not
help, because the failures sit within 2.5 um of the pins, and in both attempts they fell on the
column whose channel holds the centre of the core.

The router warns that the pins of the tiles are not on its routing grid (``DRT-0418`` and
``DRT-0419``, 1,000 warnings each before the log limit). The pins of ``fakeregfile_128x64`` are
on M4, whose tracks have a pitch of 48 nm from an offset of 12 nm, and a pin lies on a track when
its tile starts on a multiple of 48 nm. ``syn/pnr/macros.tcl`` rounds each tile origin to the
placement row height of 270 nm only. The four rows of tiles start at y = 18.09, 53.73, 89.37 and
125.01 um, none a multiple of 48 nm, so every tile pin sits off the M4 tracks and needs an off-grid
access next to about 800 other pins. Snapping the tile origins to the track grid as well
(a multiple of 2.16 um in y) was the next step.

``syn/pnr/macros.tcl`` now snaps every tile origin to the placement sites and rows and to multiples
of 48 nm in both axes, so every tile pin lies on an M4 track and its access point on an M5 track.
The column and row pitches of the grid are rounded up to multiples of 0.432 um and 2.16 um, so
every tile keeps the snap. The sixth attempt (``make pnr UNIT=kw_state NUM_CORES=4``, with the
20 um channels) placed the tiles at x = 37.152 to 151.200 um and y = 17.280 to 127.440 um. The
router gave no ``DRT-0418`` or ``DRT-0419`` warning, and the detailed route ended with no violation
(12,139, 1,418 and then 0 after its last pass) in 69 minutes at 17.9 GB. The hold check after
global route needed two passes (-2.9 ps, then +8.0 ps) and left setup at +179.8 ps. The layout
stages ran with the constraints of the earlier round (ideal input drive, 3 fF output loads), and
the sign-off step was run again on the routed layout with the current ``syn/kw.sdc``.

.. list-table:: Sign-off of the sixth attempt of ``kw_state``
   :header-rows: 1

   * - Constraints
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Slew violations
   * - earlier round
     - +222.3
     - +485.6
     - -2.3 (-2.3)
     - -11.7 (-81.3)
     - 3
   * - current ``syn/kw.sdc``
     - +216.5
     - +483.3
     - +15.8
     - -5.0 (-33.9)
     - 49

The layout has 46,040 cells and no router violation. With the current constraints it misses hold
at the fast corner on ``read_index_q[7]`` from ``ram_read_i[7]`` (-5.0 ps) and on the write data
and address pins of the tiles ``u_state_ram.g_row[1].g_column[5]`` and
``u_act_lookup_ram.g_row[0].g_column[0]`` (-3.5 to -1.5 ps). The OpenRCX parasitics took up to
13 ps from the +8.0 ps that the global route check left. The netlist that ``scripts/extract_unit.tcl``
writes for ``kw_state`` from this RTL is the same, character for character, as the one laid out.

A hold repair after detailed routing was tried on a copy of this layout and is not part of the flow.
With the OpenRCX parasitics of both corners it repaired hold to a 10 ps margin (600 cells added,
747 endpoints under the margin), legalized the new buffers with the routed cells fixed, and routed
the 1,280 changed nets again with an incremental global route and ``detailed_route``. The first
pass of that detailed route went from no violation at 20% to over 500,000 at 30%, in both tries,
and was stopped. The cause was not found.

kw_node
~~~~~~~

``kw_node`` missed setup in its first attempt with the even split of the node to tree crossing
(-54.0 ps during the repair at global route, on all 63 ``dirs_o`` bits, from the context id of
``slot_i``). The routed ``kw_tree`` needs about 650 ps of its side, so ``syn/kw.sdc`` gives
``kw_node`` 1,780 ps from the clock edge (which includes the 556 ps port delay of ``slot_i``) and
``kw_tree`` 1,000 ps.

In the second attempt 2,296 pins inside the kept ``kw_node_tree`` were over the 320 ps slew limit,
and ``repair_design`` repaired none of them. ``kw_node`` pads the bins of its features to 32
feature codes with zeros, and hierarchical synthesis mapped ``kw_node_tree`` without those
constants, so about half of its cells selected and compared constant bins fed from tie cells.
Timing treats such nets as constant, and ``repair_design`` skips a constant driver.
``syn/config.mk`` now sets ``SYNTH_OPT_HIER`` for ``kw_node``, so that ORFS propagates the constants
into the kept block before mapping. The unit shrinks from 34,222 to 16,688 cells at synthesis and
has no slew violation after placement, clock tree synthesis or global route.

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
and the payload end (``beat_end_t``) is split 1,400 ps (``kw_ingress``) to 1,380 ps
(``kw_msgsplit``). Each unit meets its side of these budgets after layout, but the wire between
unit floorplans is only in the budgets, and the three front-end units have been timed together
(``kw_front``) only before placement. The ``valid`` and ``start`` fields of ``beat_t`` pass one AND
gate after their flops and are budgeted as registered.
