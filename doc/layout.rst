Layout
======

The engine is laid out on ASAP7 block by block, because the full design of
about four million cells is far beyond what the router completes in minutes.
Each block is synthesized at the slow corner and then placed, given its clock
tree and routed by the router under the stock OpenROAD-flow-scripts. Every
block is taken through one configuration, ``pnr/config.mk``, and the
constraints of synthesis, ``syn/mcx.sdc``, so a block passes or fails on its
own logic and not on settings of its own.

A block passes when all of the following hold after detailed routing:

* every signal net is routed,
* the router reports no DRC violation,
* setup and hold slack are zero or more at the slow (WC, SS at 0.63 V and
  100 °C) and the fast (BC, FF at 0.77 V and 25 °C) corner, with wires
  extracted from the routed layout and a clock of 2,353 ps.

Every data port has its own minimum and maximum input or output delay from
``syn/mcx.sdc`` (see ``doc/synthesis.rst``), so that hold is checked at the
ports as well as between registers.

Running it
----------

You run the layout of every block with ``make pnr`` and of a subset with, for
example, ``make pnr PNR_BLOCKS="mcx_parser mcx_aes_round"``. Each block runs on
``PNR_CORES`` cores (4 by default), and ``PNR_JOBS`` blocks run at a time
(1 by default, largest first when more). ``$FLOW_HOME`` must point at the
OpenROAD flow scripts. The blocks, their
tops, parameters and file lists are listed in ``pnr/blocks``, smallest
first.

Each block gets a folder of its own, ``build/pnr/<block>``, which holds the
following files:

.. csv-table::
   :header: File, Contents
   :widths: 25, 75

   ``synth/<top>.v``, "The synthesized netlist, with its log and the inner stages that guide the equivalence checker."
   ``flow/``, "The flow's own results, logs and reports."
   ``6_final.v``, The routed netlist.
   ``rtl.txt``, "The commit, the top, its parameters and its RTL file lists, for the equivalence check of the routed netlist."
   ``summary.txt``, "The worst setup and hold path at each corner, with start and end, and the count of unrouted signal nets."
   "``route.log``, ``route_drc.rpt``", "The router's log and its list of DRC violations."

Once every block has run, ``scripts/pnr_report.py`` reads these files and
prints one line per block and corner with the worst setup and hold slack, the
DRC count and the unrouted nets, followed by every failing path. A missing
file or section, or a line it does not understand, counts as a failure, and
``make pnr`` fails when any block misses.

Settings
--------

The settings of ``pnr/config.mk`` are the platform's defaults but for the
following:

.. csv-table::
   :header: Variable, Value, Reason
   :widths: 25, 20, 55

   ``CORNER``, ``WC``, Setup is repaired and reported at the slow corner.
   ``CORNERS``, ``WC BC``, Both corners are timed at every step.
   ``WC_LIB_FILES``, "``$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)``", "The macros are timed at both corners with their only Liberty model."
   ``ADDITIONAL_LEFS``, "every ``fakeram7_*`` and ``fakeregfile_*`` of ``rtl/macros.f``", The RAM macros that the wrappers can place.
   ``ADDITIONAL_LIBS``, "the same macros", "Their timing models."
   ``MACRO_PLACE_HALO``, ``2 2``, Keeps the rows beside a macro usable.
   ``GDS_ALLOW_EMPTY``, ``fake.*``, The fake macros have no GDS.
   ``CORE_UTILIZATION``, 40 %, Leaves room for the clock tree and timing repair.
   ``CORE_MARGIN``, 2 um, Room for the power ring and the pins.
   ``RTLMP_ARGS``, ``-halo_width 6 -halo_height 2``, "Spacing of the macro placer, see below."
   ``SKIP_CTS_REPAIR_TIMING``, 1, "The repair of the clock tree step runs in its hook instead, after the ports are given their reference pin (see below)."

Seven hooks add to the flow's steps, all in OpenROAD's own commands but for
the routed repair. Two of them change the floorplan step.
``pnr/floorplan_pre.tcl`` gives a block whose core would be under 16 um, or
too small for its largest macro and a halo, a square core of that size
instead, because the power grid needs room for its straps. It also takes the
reset port ``rst_n`` out of timing until the end of the floorplan step
(``set_false_path -from``), because the reset net reaches every register
unbuffered until placement repairs it, and the repair of the floorplan step
would otherwise size cells for it. ``pnr/floorplan_post.tcl`` removes that
exception again before the constraints are written, so placement, the clock
tree, routing and the final report time the reset like any other input. These
are the only timing exceptions of the layout.

``pnr/port_reference.tcl`` runs before the clock tree and again at the start
of ``pnr/cts_post.tcl``, and times the ports from a register of the block's own
tree (see below). ``pnr/cts_post.tcl`` then runs the flow's timing repair,
and ``pnr/global_route_post.tcl`` repairs hold once more after global routing.
Both repair without the flow's limit of hold buffers (a fifth of the cell
count), which a block with many ports can reach. ``pnr/detail_route_post.tcl``
extracts the routed wires after detailed routing, and only where setup or hold
then fails does it repair them with the router's own routed repair, which
routes and extracts again after each round. The estimate of global routing
can leave a few picoseconds of hold open (``mcx_ctx_array`` missed by 6.8 ps
without this step). A block that meets keeps its routing as it is.
``pnr/final_summary.tcl`` runs after the flow's final report and writes
``summary.txt``.

The macro placer keeps 6 um on each side of a macro (``RTLMP_ARGS``), so
neighbouring macros are 12 um apart, while the keep-out for standard cells
stays at the 2 um of ``MACRO_PLACE_HALO``. Every pin of the ``fakeram7_*`` and
``fakeregfile_*`` macros sits on one edge, 210 of them on 28 um for a
``fakeregfile_64x64``, and with the placer's own spacing of 4 um the router
could not bring them out between two macros.

The flow stops at the routed netlist and its reports. The GDS merge is not
part of ``make pnr``.

Clocks at the ports
-------------------

Every data port stands for a register of a neighbouring unit, which sits
behind a clock tree like the block's own. Until the clock tree is built, the
ports are timed against a virtual port clock (``clk_ports``) of the engine's
period whose source latency is the tree delay estimate of ``syn/mcx.sdc``
(60 ps), the same figure that the engine clock carries as ideal latency.

From the clock tree step on, ``pnr/port_reference.tcl`` times every port from
the arrival of the engine clock at one register clock pin of the block
(``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``), with
the minimum and maximum delays of ``syn/mcx.sdc`` unchanged. It runs before
the tree is built and again after it, when it picks the register of median
arrival on the built tree, and the pin is kept in the constraints that every
later step reads. Because the arrival at that pin is propagated at each corner,
the ports at the slow corner are timed from the slow tree and those at the
fast corner from the fast tree. A block without a register is timed from its
clock port, and a block without a clock port keeps the port clock.

The flow's own timing repair of the clock tree step is skipped
(``SKIP_CTS_REPAIR_TIMING``) and runs in ``pnr/cts_post.tcl`` after the pin is
picked, so that it repairs against the built tree.

Note that the reference pin is one register, so an input that reaches a
register on a later branch of the tree needs as much more hold margin as that
branch is late, and an output from it has as much less setup slack. The skew
of the trees is small against the clock uncertainty (5 ps in
``mcx_esp_finish_bank``).

A single port-clock latency cannot do the same, because it is one value for
both corners. With the fast tree as its early value and the slow tree as its
late value, hold at an input at the slow corner and at an output at the fast
corner carried the difference between the trees (137 to 341 ps in
``mcx_parser``, 496 to 902 ps in ``mcx_ctx_array``). The hold repair of the
clock tree step then ran into the flow's limit of hold buffers in
``mcx_esp_finish_bank``, ``mcx_esp_finish`` and ``mcx_dispatch_ctx``.
``mcx_esp_finish_bank`` needed 10,802 hold buffers in that step, for inputs
whose minimum delay (47 ps) was less than the hold uncertainty of the time
(50 ps) and the hold time of the register.

Blocks
------

The blocks stand for the whole engine in three groups. The primitives of
``rtl/common`` and the units below 40,000 cells are laid out whole, at their
full size. The larger units are laid out as their sub-units, because their
sizes come from the constants of ``mcx_pkg`` (tenants, SAs, cache sets and
lanes), which no parameter of the unit reduces. The sub-units are chosen for
the engine's longest logic per stage and its largest shares of cells:

* the AES round and the GF(2^128) multiplier, which hold the deepest logic of
  the design and which every lane repeats (two blocks of 14 rounds and three
  multipliers a lane, six lanes, and one of each in the command manager's
  H-power unit). At the cell counts of the synthesis step of ``make pnr``
  (5,622 and 30,708) their 169 and 19 copies make up about 1.5 million of the
  engine's 4.3 million cells,
* the ESP reader, the key expansion and the H-power unit, which use the same
  logic in their own context,
* the decision stage, MSHRs and context array of the cache, the dispatch
  decision, DRR and token buckets of the scheduler, the pool and finish stages
  of commit, the counters and summary of the statistics, the window and output
  stage of sequencing, and the admission and ingress writer of the packet
  buffer, which hold the wide selects, counters and RAM-backed tables found
  throughout the control path.

The units whose logic sits almost wholly in sub-units (the ESP writer, GHASH,
the packet store, commit and dispatch) are wiring around them, so their
sub-units stand for the whole unit. Three sub-units are laid out at a reduced
size, because at full size they are past 40,000 cells. The logic per entry is
the same at both sizes, and a lookup over the entries is one level shallower.

.. csv-table::
   :header: Block, Parameter, "Engine size", "Cells at full size"
   :widths: 30, 25, 20, 25

   ``mcx_commit_tags``, ``TAG_COUNT=128``, 256 tags, "43,864"
   ``mcx_sched_lists``, ``TENANT_COUNT=32``, 64 tenants, "about 55,000"
   ``mcx_cache_tags``, ``SETS=32``, 128 sets, "over 40,000"

The three queues of the dispatch stage are ``mcx_fifo_ram`` blocks at their
engine widths (``mcx_dispatch_templates``, ``mcx_dispatch_checks`` and
``mcx_dispatch_keys``). ``mcx_parser`` has grown to 98,803 cells since its stream
sideband took the full ingress width, and it is laid out whole.

A sub-unit is timed with the same port budgets as a unit (20 % of the period
at each port). Where the engine joins two sub-units by a register this is
stricter than the design needs, and where it joins them by logic it is looser.
``mcx_esp_patch`` and ``mcx_esp_icv_place`` are logic from input to output,
so each of their paths carries both port budgets.

.. csv-table::
   :header: Unit, Laid out as
   :widths: 20, 80

   ``mcx_gcm_lane`` (six), "``mcx_aes_round``, ``mcx_gf128_mul``, ``mcx_ghash_stream``, and ``mcx_esp_reader`` of its ``mcx_esp_frame``"
   ``mcx_esp_frame``, "``mcx_esp_reader``, and for the writer ``mcx_esp_cells``, ``mcx_esp_finish``, ``mcx_esp_finish_bank`` (one of two), ``mcx_esp_patch`` and ``mcx_esp_icv_place`` (one of four)"
   ``mcx_sa_cache``, "``mcx_cache_decide``, ``mcx_ctx_array``, ``mcx_mshr``, ``mcx_cache_tags`` (32 sets)"
   ``mcx_cmd_mgr``, "``mcx_key_expand``, ``mcx_hpow``, ``mcx_cmd_fetch``, ``mcx_cmd_exec``"
   ``mcx_commit``, "``mcx_commit_pool``, ``mcx_commit_finish``, ``mcx_commit_tags`` (128 tags), ``mcx_commit_link``, ``mcx_commit_decide``, ``mcx_commit_unsent``"
   ``mcx_buf``, "``mcx_admission``, ``mcx_ingress_wr``, ``mcx_buf_wr_arb``, ``mcx_xbar``, ``mcx_buf_links``, ``mcx_buf_bank`` (one of four banks)"
   ``mcx_stats``, "``mcx_stats_counters``, ``mcx_stats_summary``"
   ``mcx_seq_replay``, "``mcx_seq_window``, ``mcx_seq_out``"
   ``mcx_sched``, "``mcx_dispatch`` (whole), ``mcx_dispatch_decide``, ``mcx_dispatch_ctx``, ``mcx_dispatch_handoff``, the three dispatch queues, ``mcx_esp_hdr``, ``mcx_drr_dir``, ``mcx_token_bucket``, ``mcx_sched_lists`` (32 tenants)"

One bank of the packet buffer is a block of its own, ``mcx_buf_bank``. It is
the single-port wrapper ``mcx_ram_sp`` at the size of a bank, 512 words of
1,024 bits, which the wrapper tiles from ``fakeram7_256x256`` macros. The
four banks are alike, so one stands for all. ``mcx_dispatch`` is laid out
whole, with its sub-units, so that the logic it holds beside them (a credit
counter, six key-slot counters and the lane outputs) lies in a block as well.

Smaller sub-units of the same kinds as those above (the key slots of a lane,
the write-back and command stages of the cache, the retry and flush stages of
the scheduler) are left out to keep the run short.

Results
-------

The results below were measured with ``make pnr-layout PNR_BLOCKS=<block>
PNR_CORES=1`` (``PNR_CORES=2`` for ``mcx_parser``), up to three blocks at a
time, with the port reference described above and the RTL of the commit in
each block's ``rtl.txt``. Slack is in picoseconds, the worst of all paths at
the corner, with wires extracted from the routed layout. Cells are the
standard cells and macros of the synthesized and of the routed netlist,
without fill and tap cells, as ``scripts/pnr_report.py`` counts them. Every
block whose final report was written has every signal net routed.

.. csv-table::
   :header: Block, Cells (synthesis), Cells (routed), WC setup, WC hold, BC setup, BC hold, DRC, Result
   :widths: 24, 10, 10, 9, 9, 9, 9, 8, 12

   ``mcx_ram_sp``, "1", "181", 1573.0, 64.9, 1592.6, 3.9, "0", met
   ``mcx_arb_prio``, "6", "13", 1187.0, 60.3, 1276.1, 28.2, "0", met
   ``mcx_arb_rr``, "21", "35", 928.3, 28.1, 1151.9, 9.7, "0", met
   ``mcx_ram_1r1w``, "92", "708", 1433.1, 60.6, 1546.0, 7.8, "0", met
   ``mcx_reg_slice``, "59", "99", 1484.6, 39.4, 1667.9, 7.7, "0", met
   ``mcx_fifo``, "156", "218", 1455.4, 45.5, 1649.9, 8.8, "0", met
   ``mcx_commit_decide``, "221", "96", 941.5, 3.6, 1164.4, 0.2, "0", met
   ``mcx_commit_unsent``, "244", "330", 659.1, 44.7, 1261.7, 5.0, "0", met
   ``mcx_crc32``, "268", "344", 261.2, 182.3, 836.1, 88.6, "0", met
   ``mcx_ffs_from``, "714", "857", 526.7, 143.3, 960.2, 69.0, "0", met
   ``mcx_buf_links``, "984", "5,471", 848.4, 37.3, 1117.3, 8.5, "0", met
   ``mcx_fifo_ram``, "1,403", "3,045", 963.9, 39.9, 1407.3, 7.0, "0", met
   ``mcx_esp_icv_place``, "2,279", "4,650", 338.0, 77.9, 862.7, 34.3, "0", met
   ``mcx_dispatch_handoff``, "2,600", "3,519", 140.9, 20.8, 1011.0, 4.9, "0", met
   ``mcx_cache_decide``, "2,827", "4,275", 243.2, 3.7, 827.4, 0.2, "0", met
   ``mcx_regs``, "3,523", "6,560", 1237.4, 15.0, 1297.9, 2.4, "0", met
   ``mcx_commit_finish``, "4,345", "6,253", 1296.8, 51.4, 1576.1, 7.9, "0", met
   ``mcx_drr_dir``, "4,613", "6,303", 370.5, 62.3, 1140.3, 7.9, "0", met
   ``mcx_esp_cells``, "5,364", "8,064", 161.5, 44.1, 1026.4, 6.3, "0", met
   ``mcx_commit_link``, "5,463", "10,200", 989.6, 30.0, 1222.2, 8.0, "0", met
   ``mcx_aes_round``, "5,622", "6,046", 175.4, 85.2, 787.5, 38.9, "0", met
   ``mcx_axi_master``, "6,935", "15,038", 873.6, 23.3, 1118.9, 6.1, "0", met
   ``mcx_commit_pool``, "7,942", "10,261", 1080.1, 46.3, 1466.5, 8.1, "0", met
   ``mcx_esp_hdr``, "8,149", "13,081", 229.2, 23.3, 1050.5, 3.6, "0", met
   ``mcx_dispatch_decide``, "8,437", "14,245", 152.8, 21.8, 811.8, 3.6, "0", met
   ``mcx_key_expand``, "8,745", "15,012", 1079.3, 31.3, 1505.8, 5.3, "0", met
   ``mcx_ghash_stream``, "9,080", "16,066", 1051.3, 19.5, 1294.5, 5.3, "0", met
   ``mcx_event_wr``, "15,999", "23,010", 103.0, 40.9, 874.5, 7.4, "0", met
   ``mcx_esp_finish_bank``, "12,744", "35,701", 1009.7, 17.7, 1402.0, 2.0, "0", met
   ``mcx_dispatch_templates``, "12,403", "20,853", 1260.9, 30.9, 1542.0, 6.7, "0", met
   ``mcx_dispatch_checks``, "12,972", "21,413", 1259.8, 34.8, 1511.9, 6.9, "0", met
   ``mcx_stats_counters``, "17,062", "45,323", 255.2, 22.9, 1115.7, 10.0, "0", met
   ``mcx_egress``, "13,778", "23,101", 549.6, 33.9, 1212.0, 5.2, "0", met
   ``mcx_esp_finish``, "14,873", "37,238", 623.4, 28.7, 1080.0, 4.9, "0", met
   ``mcx_dispatch_ctx``, "14,604", "29,331", 338.9, 22.9, 1100.3, 3.5, "0", met
   ``mcx_cmd_fetch``, "15,095", "21,921", 346.1, 31.1, 1117.3, 7.4, "0", met
   ``mcx_classify``, "15,817", "23,319", 536.1, 33.4, 1317.5, 7.0, "0", met
   ``mcx_seq_out``, "27,682", "42,286", 339.9, 40.1, 891.2, 7.5, "0", met
   ``mcx_esp_reader``, "15,867", "22,442", 1087.5, 35.5, 1287.2, 8.2, "0", met
   ``mcx_admission``, "16,859", "22,328", 161.4, 15.8, 850.1, 5.0, "0", met
   ``mcx_ctx_array``, "17,406", "89,122", 169.9, 9.9, 900.7, 9.0, "0", met
   ``mcx_spi_lookup``, "19,985", "26,739", 184.7, 28.7, 1031.5, 5.0, "0", met
   ``mcx_stats_summary``, "17,662", "22,396", 396.6, 72.9, 1175.1, 8.4, "0", met
   ``mcx_token_bucket``, "28,464", "33,122", 345.4, 59.5, 1161.3, 7.7, "0", met
   ``mcx_seq_window``, "28,246", "40,795", 109.2, 23.1, 1075.4, 7.8, "0", met
   ``mcx_commit_tags``, "21,000", "26,113", 479.4, 68.4, 930.6, 8.3, "0", met
   ``mcx_esp_patch``, "25,702", "33,474", 109.5, 48.7, 763.8, 8.8, "0", met
   ``mcx_dispatch_keys``, "25,414", "51,171", 1284.7, 28.8, 1532.3, 8.6, "0", met
   ``mcx_buf_wr_arb``, "27,547", "53,478", 397.0, 36.6, 872.2, 5.7, "0", met
   ``mcx_sched_lists``, "26,147", "46,340", 434.3, 50.6, 917.4, 8.6, "0", met
   ``mcx_gf128_mul``, "30,708", "33,677", 855.7, 50.3, 1347.5, 8.7, "0", met
   ``mcx_mshr``, "34,975", "68,961", 330.8, 19.9, 862.6, 5.0, "0", met
   ``mcx_ingress_wr``, "36,144", "54,906", 500.8, 33.2, 1117.1, 6.5, "0", met
   ``mcx_xbar``, "29,253", "66,604", 520.7, 53.5, 1197.3, 6.2, "0", met
   ``mcx_cache_tags``, "33,758", "40,880", 247.8, 50.4, 820.2, 8.2, "0", met
   ``mcx_cmd_exec``, "36,321", "83,503", 344.7, 18.0, 1097.2, 7.0, "0", met
   ``mcx_hpow``, "38,363", "44,459", 1019.9, 41.4, 1558.4, 8.1, "0", met
   ``mcx_parser``, "98,803", "168,468", 429.6, 29.7, 1253.6, 2.6, "0", met

All 58 blocks meet every target: every signal net is routed, the router
reports no DRC violation, and setup and hold slack are positive at both
corners. ``scripts/pnr_report.py`` passes on all of them.

Each block was synthesized from the RTL of the commit named in its
``rtl.txt``. The RTL of the layout blocks did not change between those
commits, except that ``mcx_xbar``, ``mcx_esp_reader``, ``mcx_egress`` and
``mcx_event_wr`` were laid out from the crossbar and event writer changes
(commit ``11fe784``).

The routed repair of ``pnr/detail_route_post.tcl`` was added while the
blocks ran. Eleven blocks went through it from the start (``mcx_buf_wr_arb``,
``mcx_event_wr``, ``mcx_egress``, ``mcx_esp_reader``, ``mcx_xbar``,
``mcx_sched_lists``, ``mcx_gf128_mul``, ``mcx_ingress_wr``,
``mcx_cache_tags``, ``mcx_cmd_exec`` and ``mcx_hpow``), and two were taken on
from their own global routing through it. ``mcx_ctx_array`` had missed hold
at the slow corner by 6.8 ps without it, on a path from a register-file macro
into a register, and ``mcx_mshr`` had stopped at detailed routing because its
run started before the step was complete. The other blocks did not go through
it, and their final reports meet every target. Note that the timing of the repair step and that of the final report
disagree. The step sees less hold slack and more setup slack, for example
2.9 ps of hold and 1,211.9 ps of setup in ``mcx_esp_reader``, where the final
report gives 8.2 ps and 1,087.5 ps, and it saw a hold miss of 27.4 ps in
``mcx_ctx_array`` where the final report of a routing from the same global
routing gave 6.8 ps. The final report decides. The step found hold misses of
0.5 to 44.0 ps in every block that went through it but ``mcx_esp_reader``
and repaired them, so it would likely change the blocks laid out without it.

Most of the growth from the synthesized to the routed netlist is hold and
port buffers. Across the blocks, 871,746 synthesized cells became 1,503,444
routed cells, with 325,885 hold buffers and 167,030 buffers at the ports.
These blocks were laid out with a hold uncertainty of 50 ps, the same as for
setup, so every data input needed hold buffers, because its minimum delay
(47 ps) was less than that uncertainty and the hold time of the register, and
registers that feed each other directly needed them at the fast corner as
well. ``syn/mcx.sdc`` now gives hold an uncertainty of 10 ps, because jitter
does not enter a hold check, which launches and captures on the same edge.
The blocks of the table have not been laid out again with it, so their
buffer counts are those of the old figure. In the blocks with RAM macros the clock tree reaches the
macros up to 365 ps before the registers (``mcx_stats_counters``,
``mcx_ctx_array`` 360 ps, ``mcx_seq_window`` 315 ps), so each macro read path
is padded for hold. Blocks without macros have a skew of 15 ps or less.

Each block took about one minute (``mcx_commit_unsent``) to 23 minutes
(``mcx_ctx_array``) on one core, and ``mcx_parser`` 16 minutes on two, with
two or three blocks running beside simulations on eight cores. All blocks
together took 18,542 s.

Equivalence and gate-level simulation
-------------------------------------

Every routed block is proved equal to its RTL by the equivalence checker, and
the synthesized netlist of the whole engine runs a top-level test in the
simulator. Both are part of ``make pnr`` and run outside CI. The tools and
their settings are described in ``tools/README.rst``.

You prove the routed blocks with ``make eqcheck`` once the layouts exist. It
reads ``rtl.txt`` in every folder under ``build/pnr``, builds a reference from
the RTL file lists, the top and the parameters given there, and checks
``6_final.v`` against it with the synthesis stages of the block as hints.
``EQCHECK_NETLIST=synthesized`` checks the synthesized netlist instead, and
``EQCHECK_BLOCKS="a b"`` a subset. The claim is that every power-up state of
the netlist behaves as some power-up state of the RTL under every input
sequence, with the single clock ``clk``. The RAM macros are black boxes, so
their pins are compared but not their contents. Where the RTL itself leaves a
value unknown (a read past the end of an array, for example), the netlist may
hold any value there, and the run lists these places. Only a proof passes. A
difference, a run that gives no answer within ``EQCHECK_WALL`` seconds, or a
block whose files are missing fails ``make eqcheck``. After the blocks, one
logic gate of the smallest passed block that has one is changed in a copy of
its netlist, and the run fails unless that change is found.

The results below were measured with ``make eqcheck
EQCHECK_BLOCKS=<block>`` on three threads, on the routed netlist of each
layout in the results table above, against the RTL of the commit in its
``rtl.txt``. Cells are counted in the checked netlist, macros included. RTL
unknowns counts the places where the RTL leaves a value unknown, which are
proved with those values free.

.. csv-table::
   :header: Block, Netlist, RTL commit, Cells, RTL unknowns, Result, Time (s)
   :widths: 24, 10, 10, 10, 10, 24, 10

   ``mcx_admission``, routed, ba19d21, "22,328", none, Equal, 39
   ``mcx_aes_round``, routed, 9d4a72d, "6,046", none, Equal, 5
   ``mcx_arb_prio``, routed, 5fae08c, 13, none, Equal, 4
   ``mcx_arb_rr``, routed, 5fae08c, 35, none, Equal, 2
   ``mcx_axi_master``, routed, 9d4a72d, "15,038", none, Equal, 20
   ``mcx_buf_links``, routed, 9d4a72d, "5,471", none, Equal, 7
   ``mcx_buf_wr_arb``, routed, f4e341b, "53,478", none, Equal, 16
   ``mcx_cache_decide``, routed, 9d4a72d, "4,275", none, Equal, 8
   ``mcx_cache_tags``, routed, bc9446a, "40,880", 1, Equal, 42
   ``mcx_classify``, routed, ba19d21, "23,319", none, Equal, 6
   ``mcx_cmd_exec``, routed, bc9446a, "83,503", 1, Equal, 19
   ``mcx_cmd_fetch``, routed, ba19d21, "21,921", none, Equal, 7
   ``mcx_commit_decide``, routed, 9d4a72d, 96, none, Equal, 2
   ``mcx_commit_finish``, routed, 9d4a72d, "6,253", none, Equal, 6
   ``mcx_commit_link``, routed, 9d4a72d, "10,200", none, Equal, 5
   ``mcx_commit_pool``, routed, 9d4a72d, "10,261", none, Equal, 18
   ``mcx_commit_tags``, routed, ba19d21, "26,113", none, Equal, 24
   ``mcx_commit_unsent``, routed, 9d4a72d, 330, none, Equal, 5
   ``mcx_crc32``, routed, 9d4a72d, 344, none, Equal, 5
   ``mcx_ctx_array``, routed, ba19d21, "89,122", none, Equal, 71
   ``mcx_dispatch_checks``, routed, 9d4a72d, "21,413", 1, Equal, 7
   ``mcx_dispatch_ctx``, routed, ba19d21, "29,331", none, Equal, 6
   ``mcx_dispatch_decide``, routed, 9d4a72d, "14,245", 1, Equal, 4
   ``mcx_dispatch_handoff``, routed, 9d4a72d, "3,519", 2, Equal, 7
   ``mcx_dispatch_keys``, routed, ba19d21, "51,171", 2, Equal, 32
   ``mcx_dispatch_templates``, routed, 9d4a72d, "20,853", 1, Equal, 8
   ``mcx_drr_dir``, routed, 9d4a72d, "6,303", none, Equal, 5
   ``mcx_egress``, routed, 11fe784, "23,101", none, Equal, 9
   ``mcx_esp_cells``, routed, 9d4a72d, "8,064", none, Equal, 6
   ``mcx_esp_finish``, routed, ba19d21, "37,238", 1, Equal, 10
   ``mcx_esp_finish_bank``, routed, 7876ef5, "35,701", none, Equal, 13
   ``mcx_esp_hdr``, routed, 9d4a72d, "13,081", none, Equal, 45
   ``mcx_esp_icv_place``, routed, 9d4a72d, "4,650", none, Equal, 8
   ``mcx_esp_patch``, routed, ba19d21, "33,474", none, Equal, 34
   ``mcx_esp_reader``, routed, 11fe784, "22,442", 1, Equal, 5
   ``mcx_event_wr``, routed, 11fe784, "23,010", none, Equal, 9
   ``mcx_ffs_from``, routed, 9d4a72d, 857, none, Equal, 5
   ``mcx_fifo``, routed, 9d4a72d, 218, none, Equal, 2
   ``mcx_fifo_ram``, routed, 9d4a72d, "3,045", 1, Equal, 7
   ``mcx_gf128_mul``, routed, 11fe784, "33,677", none, Equal, 39
   ``mcx_ghash_stream``, routed, 9d4a72d, "16,066", none, Equal, 4
   ``mcx_hpow``, routed, 1ecf08b, "44,459", 1, Equal, 12
   ``mcx_ingress_wr``, routed, 11fe784, "54,906", 1, Equal, 55
   ``mcx_key_expand``, routed, 9d4a72d, "15,012", 1, Equal, 4
   ``mcx_mshr``, routed, 037bf20, "68,961", 1, Equal, 47
   ``mcx_parser``, routed, 5fae08c, "168,468", 1, Equal, 136
   ``mcx_ram_1r1w``, routed, 5fae08c, 708, none, Equal, 3
   ``mcx_ram_sp``, routed, 5fae08c, 181, none, Equal, 7
   ``mcx_reg_slice``, routed, 5fae08c, 99, none, Equal, 3
   ``mcx_regs``, routed, 9d4a72d, "6,560", none, Equal, 12
   ``mcx_sched_lists``, routed, 11fe784, "46,340", 1, Equal, 213
   ``mcx_seq_out``, routed, ba19d21, "42,286", 1, Equal, 41
   ``mcx_seq_window``, routed, ba19d21, "40,795", none, Equal, 18
   ``mcx_spi_lookup``, routed, ba19d21, "26,739", 1, Equal, 20
   ``mcx_stats_counters``, routed, 9d4a72d, "45,323", 1, Equal, 43
   ``mcx_stats_summary``, routed, ba19d21, "22,396", none, Equal, 13
   ``mcx_token_bucket``, routed, ba19d21, "33,122", none, Equal, 48
   ``mcx_xbar``, routed, 11fe784, "66,604", none, Equal, 93

Of the 58 blocks, 58 are proved equal to their RTL on the layouts above.
A block marked "not checked yet" had no result from the checker when this
table was taken.

The changed-gate check ran on ``mcx_arb_prio``, the smallest passed block with
a gate. Its first ``AND2x2`` was replaced by an ``OR2x2`` in a copy of the
routed netlist, and the checker found the difference in 5 s. In an earlier
run the checker gave no answer within 1,216 s on a changed gate in
``mcx_parser``, so a changed gate in a block of that size can go unreported.

You run the gate-level test with ``make gls`` after ``make synth``. It
compiles the top-level testbench against ``build/synth/mcx_top/mcx_top.v``
(``GLS_NETLIST``, which can name any existing netlist of ``mcx_top``, so the
design is not synthesized again) in place of the RTL, with the behavioral
models of the RAM macros and the ASAP7 cell models without timing, and runs
``top_smoke_outbound`` (``GLS_TEST``) from an unknown state. The bound RTL
checkers are left out, because they name signals inside the RTL. In their
place a port check in ``dv/gls`` watches the engine's control outputs: every
``tvalid`` and ``tready``, every AXI4 ``valid`` and ``ready`` and every
AXI4-Lite ``valid`` and ``ready``. The engine has no interrupt output. From
the first clock edge that samples ``rst_n`` low, each of them must be known
at every cycle, and low while ``rst_n`` stays low. A run ends at the
testbench's watchdog after ``GLS_MAX_CYCLES`` cycles (40,000, about four times
the length of the smoke test), so a handshake that stays unknown fails it in
minutes.

``make gls-rtl`` runs the same test and check on the RTL, also from an
unknown state, with the units of ``GLS_UNITS`` taken from their synthesized
netlists. A unit whose ports are interfaces is placed inside a module with
the ports of its RTL, so every unit with default parameters can be swapped.
Every copy of a swapped unit in the engine then runs in gates.

.. csv-table::
   :header: Design, Cells in gates, Result, Cycles in and out of reset, Time, Memory
   :widths: 30, 12, 18, 16, 12, 12

   "Full netlist of the current RTL, lanes kept (``make synth``), ``make gls``", "4,281,567", Pass, "18, 9,678", 539 s, "4,918 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_inbound``", "4,281,567", Pass, "18, 7,321", 325 s, "7,438 MiB"
   "Full netlist of the current RTL, lanes and cache kept, ``make gls``", "4,286,941", Pass, "18, 9,678", 91 s, "6,274 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_inbound``", "4,286,941", Pass, "18, 7,321", 105 s, "5,562 MiB"
   "RTL with ``mcx_esp_frame`` in gates, ``make gls-rtl``", "876,582 (six copies of 146,097)", Pass, "18, 9,678", 75 s, "1,836 MiB"
   "RTL, ``make gls-rtl``", -, Pass, "18, 9,678", 33 s, 690 MiB

The full netlists come from the two synthesis runs of the current RTL in
``doc/synthesis.rst``, one with only ``mcx_gcm_lane`` built once (the default
of ``SYNTH_KEEP``) and one with ``mcx_sa_cache`` built once as well. Each run
used three threads, and the first two rows ran beside CI, so the times are
only a guide. The two ``make gls-rtl`` rows are of earlier RTL.

Each row is seed 1 of its test. ``top_smoke_outbound`` carries six outbound
frames and ``top_smoke_inbound`` six inbound ones, and both read the counters
back. Because the cell models run without delays, these runs show that the
netlist leaves reset with every control known and carries traffic as the RTL
does, and say nothing of timing.

To show that the port check finds an unknown output, the flop of
``s_axil_bvalid`` in a netlist of ``mcx_regs`` was given its own output as
its next state, so that it keeps the unknown value of power-up. With that
unit in gates ``make gls-rtl`` failed. The port check reported
``s_axil_bvalid`` unknown from the first edge after reset and counted 179,320
unknown control values in 39,981 cycles, and the test stalled on its first
AXI4-Lite write until the watchdog ended it at 40,000 cycles.
