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

The ChaCha20-Poly1305 lanes add two blocks for their deepest logic: one stage
of the ChaCha20 generator (``mcx_chacha_stage``, two add-xor-rotate steps of
four quarter rounds, 3,884 cells), of which every lane repeats 20, and the
Poly1305 multiplier modulo 2^130 - 5 (``mcx_poly_mul``, 55,369 cells, laid out
whole past the 40,000-cell guide because it has no size to reduce), of which
every lane has two. Both are in the results below. Their first layout, on the
RTL of commit ``14d7f54`` (``make pnr-layout PNR_BLOCKS="mcx_chacha_stage
mcx_poly_mul"``), gave the same figures.

The three queues of the dispatch stage are ``mcx_fifo_ram`` blocks at their
engine widths (``mcx_dispatch_templates``, ``mcx_dispatch_checks`` and
``mcx_dispatch_keys``). ``mcx_parser`` has grown to 99,384 cells since its stream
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

The results below come from three runs. The first, one run of ``make pnr
PNR_JOBS=4 PNR_CORES=2`` on commit ``7856c21`` in a clean clone on eight cores,
laid out every block of ``pnr/blocks`` on the RTL of commit ``e5d5aa6``. The
second, ``make pnr-layout PNR_JOBS=4 PNR_CORES=2`` with 21 blocks whose logic
differed from that commit, started on commit ``b706ea3``. Documents were
committed while it ran, so the ``rtl.txt`` of such a block names one of
``b706ea3``, ``42c45b5`` and ``cb88d14``, which have the same RTL. The third,
``make pnr-layout PNR_JOBS=2 PNR_CORES=2`` with the 13 blocks whose logic the
current RTL changed again, ran on commit ``eba148f``, whose RTL is that of the
current main and of the latest ``make synth`` (``doc/synthesis.rst``). Those
13 are every block that holds a changed module or reads a changed type of the
shared packages (the packet descriptor, the parse result, the cache line tag
and the dispatch check entry), found by comparing the netlists that an
elaboration of each block gives at both commits, or for a block with
interface ports its module files and the types they name. The other 49
blocks hold only modules and types that are the same, so their layout of the
first or second run stands. The Commit column names the run of each row, whose ``rtl.txt`` names
the same commit. Every layout used the hold uncertainty of 10 ps and the port
reference described above. The rows are those that ``scripts/pnr_report.py``
printed at the end of the layout step. Slack is in picoseconds, the worst of
all paths at the corner, with wires extracted from the routed layout. Cells
are the standard cells and macros of the synthesized and of the routed
netlist, without fill and tap cells, as ``scripts/pnr_report.py`` counts them.
Every block has every signal net routed.

.. csv-table::
   :header: Block, Cells (synthesis), Cells (routed), WC setup, WC hold, BC setup, BC hold, DRC, Result, Commit
   :widths: 22, 10, 10, 8, 8, 8, 8, 6, 8, 12

   ``mcx_ram_sp``, 1, 101, 1572.4, 44.9, 1592.4, 15.4, "0", met, ``7856c21``
   ``mcx_arb_prio``, 6, 13, 1187.0, 100.3, 1276.1, 68.2, "0", met, ``7856c21``
   ``mcx_arb_rr``, 21, 35, 928.3, 68.1, 1151.9, 49.7, "0", met, ``7856c21``
   ``mcx_ram_1r1w``, 92, 623, 1431.8, 43.7, 1546.3, 21.0, "0", met, ``7856c21``
   ``mcx_reg_slice``, 59, 83, 1523.9, 66.4, 1685.2, 32.8, "0", met, ``7856c21``
   ``mcx_fifo``, 156, 183, 1488.7, 72.7, 1668.4, 31.7, "0", met, ``7856c21``
   ``mcx_commit_decide``, 221, 96, 941.5, 43.6, 1164.4, 40.2, "0", met, ``7856c21``
   ``mcx_commit_unsent``, 244, 330, 657.8, 84.6, 1261.2, 43.3, "0", met, ``7856c21``
   ``mcx_crc32``, 268, 344, 261.2, 222.3, 836.1, 128.6, "0", met, ``7856c21``
   ``mcx_ffs_from``, 714, 857, 526.7, 183.3, 960.2, 109.0, "0", met, ``7856c21``
   ``mcx_chacha_stage``, "3,884", "5,819", 155.4, 49.8, 1013.1, 31.0, "0", met, ``7856c21``
   ``mcx_buf_links``, 984, "5,287", 720.8, 48.6, 1119.9, 31.3, "0", met, ``7856c21``
   ``mcx_buf_bank``, "1,047", "3,364", 1157.3, 41.5, 1507.9, 14.7, "0", met, ``7856c21``
   ``mcx_fifo_ram``, "1,403", "2,851", 959.9, 79.5, 1402.1, 31.5, "0", met, ``7856c21``
   ``mcx_esp_icv_place``, "2,279", "4,650", 338.0, 117.9, 862.7, 74.3, "0", met, ``7856c21``
   ``mcx_dispatch_handoff``, "2,821", "3,354", 161.9, 58.9, 1024.5, 24.2, "0", met, ``cb88d14``
   ``mcx_cache_decide``, "3,318", "4,793", 207.8, 43.7, 805.4, 40.2, "0", met, ``eba148f``
   ``mcx_regs``, "3,523", "5,785", 1236.3, 50.7, 1297.3, 28.9, "0", met, ``7856c21``
   ``mcx_commit_finish``, "4,345", "4,880", 1324.7, 61.5, 1585.2, 28.7, "0", met, ``cb88d14``
   ``mcx_drr_dir``, "4,613", "5,350", 349.6, 64.9, 1127.7, 24.0, "0", met, ``cb88d14``
   ``mcx_esp_cells``, "5,364", "6,945", 192.6, 49.9, 1023.7, 32.3, "0", met, ``7856c21``
   ``mcx_commit_link``, "5,463", "8,460", 1056.8, 43.8, 1252.3, 25.4, "0", met, ``7856c21``
   ``mcx_aes_round``, "5,622", "6,046", 175.4, 125.2, 787.5, 78.9, "0", met, ``7856c21``
   ``mcx_axi_master``, "6,935", "11,815", 913.1, 42.4, 1133.8, 29.0, "0", met, ``7856c21``
   ``mcx_commit_pool``, "7,942", "8,201", 1084.7, 66.5, 1471.8, 31.4, "0", met, ``7856c21``
   ``mcx_esp_hdr``, "8,158", "10,125", 205.0, 46.0, 1045.4, 23.3, "0", met, ``eba148f``
   ``mcx_dispatch_decide``, "9,063", "12,544", 203.2, 52.8, 861.7, 31.2, "0", met, ``eba148f``
   ``mcx_key_expand``, "8,661", "11,336", 1097.8, 50.9, 1515.7, 30.7, "0", met, ``7856c21``
   ``mcx_ghash_stream``, "9,080", "13,124", 1189.7, 43.7, 1296.0, 11.9, "0", met, ``7856c21``
   ``mcx_event_wr``, "15,999", "18,761", 135.6, 44.9, 881.1, 23.6, "0", met, ``7856c21``
   ``mcx_esp_finish_bank``, "12,744", "23,779", 1047.1, 20.9, 1421.8, 22.3, "0", met, ``7856c21``
   ``mcx_dispatch_templates``, "12,572", "16,685", 1209.2, 59.8, 1525.2, 31.2, "0", met, ``cb88d14``
   ``mcx_dispatch_checks``, "11,430", "15,431", 1306.5, 60.6, 1533.8, 31.0, "0", met, ``eba148f``
   ``mcx_stats_counters``, "17,913", "43,822", 312.9, 41.0, 1078.7, 26.9, "0", met, ``cb88d14``
   ``mcx_egress``, "14,324", "18,404", 600.1, 54.6, 1233.4, 23.9, "0", met, ``7856c21``
   ``mcx_esp_finish``, "14,880", "34,022", 610.5, 6.6, 1072.1, 16.6, "0", met, ``7856c21``
   ``mcx_dispatch_ctx``, "14,914", "22,782", 334.1, 28.7, 1097.5, 22.4, "0", met, ``eba148f``
   ``mcx_cmd_fetch``, "15,095", "17,426", 372.3, 23.8, 1130.5, 26.4, "0", met, ``7856c21``
   ``mcx_classify``, "16,372", "18,435", 604.4, 42.9, 1398.8, 23.1, "0", met, ``eba148f``
   ``mcx_seq_out``, "29,612", "38,392", 346.2, 51.9, 937.2, 23.3, "0", met, ``7856c21``
   ``mcx_esp_reader``, "16,913", "18,961", 1174.3, 20.4, 1283.0, 21.8, "0", met, ``7856c21``
   ``mcx_admission``, "22,044", "25,209", 142.8, 26.6, 750.0, 27.8, "0", met, ``7856c21``
   ``mcx_ctx_array``, "17,402", "75,710", 479.3, 34.8, 1039.6, 30.4, "0", met, ``cb88d14``
   ``mcx_spi_lookup``, "19,847", "22,200", 289.3, 42.8, 1086.9, 19.4, "0", met, ``eba148f``
   ``mcx_stats_summary``, "17,662", "18,630", 408.1, 67.0, 1154.1, 25.1, "0", met, ``7856c21``
   ``mcx_token_bucket``, "28,464", "30,193", 385.3, 65.6, 1170.7, 24.7, "0", met, ``cb88d14``
   ``mcx_seq_window``, "27,086", "39,341", 222.1, 29.2, 1048.1, 24.9, "0", met, ``7856c21``
   ``mcx_commit_tags``, "24,247", "26,134", 440.0, 64.7, 937.4, 23.9, "0", met, ``7856c21``
   ``mcx_esp_patch``, "25,702", "33,373", 103.9, 76.0, 735.6, 29.9, "0", met, ``7856c21``
   ``mcx_dispatch_keys``, "25,414", "37,460", 1271.5, 29.4, 1498.1, 25.9, "0", met, ``7856c21``
   ``mcx_buf_wr_arb``, "27,547", "44,478", 414.3, 51.5, 896.6, 25.1, "0", met, ``7856c21``
   ``mcx_sched_lists``, "48,996", "68,775", 168.6, 65.9, 799.8, 33.0, "0", met, ``eba148f``
   ``mcx_gf128_mul``, "30,708", "33,501", 878.0, 71.4, 1367.3, 26.3, "0", met, ``7856c21``
   ``mcx_mshr``, "39,172", "61,516", 346.1, 35.7, 872.8, 20.3, "0", met, ``eba148f``
   ``mcx_ingress_wr``, "36,295", "41,310", 524.1, 52.8, 1132.7, 23.5, "0", met, ``eba148f``
   ``mcx_xbar``, "29,922", "49,062", 479.6, 58.2, 1166.9, 24.0, "0", met, ``7856c21``
   ``mcx_cache_tags``, "33,122", "36,197", 231.0, 35.2, 810.6, 26.1, "0", met, ``eba148f``
   ``mcx_cmd_exec``, "37,155", "58,028", 367.9, 21.1, 1134.8, 20.2, "0", met, ``b706ea3``
   ``mcx_hpow``, "38,363", "43,407", 1097.8, 55.6, 1570.3, 29.3, "0", met, ``7856c21``
   ``mcx_poly_mul``, "55,369", "59,147", 411.8, 18.7, 1405.4, 24.2, "0", met, ``7856c21``
   ``mcx_parser``, "113,821", "123,946", 501.2, 36.1, 1281.2, 10.8, "0", met, ``eba148f``
   ``mcx_dispatch``, "100,828", "138,742", 219.3, 36.6, 829.4, 2.3, "0", met, ``eba148f``

All 62 blocks meet every target: every signal net is routed, the router
reports no DRC violation, and setup and hold slack are positive at both
corners. ``scripts/pnr_report.py`` passes on all of them. The least setup
slack is 103.9 ps (``mcx_esp_patch`` at the slow corner) and the least hold
slack 2.3 ps (``mcx_dispatch`` at the fast corner). Three blocks of the
second run give the same figures as in the first (``mcx_cache_tags``,
``mcx_ctx_array`` and ``mcx_token_bucket``), because their netlists did not
change.

``mcx_dispatch`` (100,828 cells synthesized, 138,742 routed) holds the whole
dispatch stage with its register-file macros, and ``mcx_buf_bank`` one bank of
the packet buffer, whose eight ``fakeram7_256x256`` macros were placed by the
macro placer with the settings above.

Five blocks of the second run missed hold after detailed routing and went
through the routed repair of ``pnr/detail_route_post.tcl``: ``mcx_ctx_array``
(-3.3 ps before the repair), ``mcx_dispatch`` (-24.9 ps, which the repair
closed at a setup slack of 20.8 ps, against 263.8 ps before it),
``mcx_parser`` (-7.8 ps), ``mcx_mshr`` (-0.6 ps) and ``mcx_stats_counters``
(-5.7 ps). In the first run ``mcx_spi_lookup`` was repaired as well. In the
third run three blocks were repaired: ``mcx_dispatch`` (-23.9 ps before the
repair, setup slack 219.5 ps after it), ``mcx_parser`` (-17.9 ps) and
``mcx_spi_lookup`` (-5.8 ps). The other blocks met after detailed routing and
kept their routing as it was.

Most of the growth from the synthesized to the routed netlist is buffers at
the ports and for hold. Across the 62 rows of the table, 1,088,221 synthesized
cells became 1,490,653 routed cells. In the first run, whose 62 blocks gave
1,065,967 and 1,459,218, the routed netlists held 55,679 hold buffers and
195,460 buffers at the ports (93,019 at inputs and 102,441 at outputs),
counted by the instance names that the repair steps give them. In a layout
run of earlier RTL with a hold uncertainty of 50 ps, 871,746 synthesized
cells had become 1,503,444 routed cells with 325,885 hold buffers, because
every data input's minimum delay (47 ps) was below that uncertainty.

In the run of release 1.0 the final reports gave a clock skew of up to
404.6 ps in the blocks with RAM macros (``mcx_stats_counters``,
``mcx_seq_window`` 402.7 ps, ``mcx_mshr`` 378.3 ps, ``mcx_ctx_array``
377.0 ps), because the tree reaches the macros before the registers, so each
macro read path is padded for hold. The largest blocks without macros
(``mcx_xbar``, ``mcx_cmd_exec``, ``mcx_esp_finish``, ``mcx_token_bucket``,
``mcx_hpow`` and ``mcx_gf128_mul``) gave 62 to 97 ps. The skew was not read
again in the two runs of the table.

The layout step of the first run took about 36 minutes of wall time and 8,556
s of block time, from 39 s (``mcx_arb_prio``) to 714 s (``mcx_dispatch``),
four blocks at a time on two cores each, with ``make lint`` beside it for its
first 10 minutes. That of the second took 23 minutes and 5,585 s of block
time, up to 1,275 s (``mcx_dispatch``), four blocks at a time on two cores
each, beside two netlist simulations and top-level tests. Release 1.0 was laid out on commit ``ace9c8f`` (RTL of ``179ed65``),
where all 60 blocks of that time met every target as well, with a least setup
slack of 59.2 ps (``mcx_admission``) and a least hold slack of 5.2 ps
(``mcx_dispatch``).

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

The results below come from three runs, each on the routed netlist of each block
against the RTL of the commit in its ``rtl.txt``, one block at a time. The
rows of commit ``7856c21`` are the equivalence step of the first ``make pnr``
run above, on three threads. The rows of ``b706ea3``, ``42c45b5`` and
``cb88d14`` are ``make eqcheck EQCHECK_THREADS=2`` with the blocks of the
second layout run in ``EQCHECK_BLOCKS``. The 13 rows of ``eba148f`` are ``make
eqcheck EQCHECK_THREADS=3`` on the folder of the third layout run, which held
only its blocks, beside ``.ci/run``. It found the changed gate in
``mcx_cache_decide``.
Cells are counted in the checked netlist, macros included. RTL unknowns counts
the places where the RTL leaves a value unknown, which are proved with those
values free.

.. csv-table::
   :header: Block, Netlist, RTL commit, Cells, RTL unknowns, Result, Time (s)
   :widths: 24, 10, 10, 10, 10, 24, 10

   ``mcx_admission``, routed, 7856c21, "25,209", none, Equal, 43
   ``mcx_aes_round``, routed, 7856c21, "6,046", none, Equal, 4
   ``mcx_arb_prio``, routed, 7856c21, 13, none, Equal, 1
   ``mcx_arb_rr``, routed, 7856c21, 35, none, Equal, 1
   ``mcx_axi_master``, routed, 7856c21, "11,815", none, Equal, 3
   ``mcx_buf_bank``, routed, 7856c21, "3,364", none, Equal, 1
   ``mcx_buf_links``, routed, 7856c21, "5,287", none, Equal, 2
   ``mcx_buf_wr_arb``, routed, 7856c21, "44,478", none, Equal, 13
   ``mcx_cache_decide``, routed, eba148f, "4,793", none, Equal, 1
   ``mcx_cache_tags``, routed, eba148f, "36,197", 1, Equal, 22
   ``mcx_chacha_stage``, routed, 7856c21, "5,819", none, Equal, 2
   ``mcx_classify``, routed, eba148f, "18,435", none, Equal, 3
   ``mcx_cmd_exec``, routed, b706ea3, "58,028", 1, Equal, 52
   ``mcx_cmd_fetch``, routed, 7856c21, "17,426", none, Equal, 4
   ``mcx_commit_decide``, routed, 7856c21, 96, none, Equal, 1
   ``mcx_commit_finish``, routed, cb88d14, "4,880", none, Equal, 6
   ``mcx_commit_link``, routed, 7856c21, "8,460", none, Equal, 3
   ``mcx_commit_pool``, routed, 7856c21, "8,201", none, Equal, 4
   ``mcx_commit_tags``, routed, 7856c21, "26,134", none, Equal, 19
   ``mcx_commit_unsent``, routed, 7856c21, 330, none, Equal, 1
   ``mcx_crc32``, routed, 7856c21, 344, none, Equal, 2
   ``mcx_ctx_array``, routed, cb88d14, "75,710", none, Equal, 50
   ``mcx_dispatch``, routed, eba148f, "138,742", 8, Equal, 42
   ``mcx_dispatch_checks``, routed, eba148f, "15,431", 1, Equal, 2
   ``mcx_dispatch_ctx``, routed, eba148f, "22,782", none, Equal, 2
   ``mcx_dispatch_decide``, routed, eba148f, "12,544", 1, Equal, 2
   ``mcx_dispatch_handoff``, routed, cb88d14, "3,354", 2, Equal, 8
   ``mcx_dispatch_keys``, routed, 7856c21, "37,460", 2, Equal, 12
   ``mcx_dispatch_templates``, routed, cb88d14, "16,685", 1, Equal, 12
   ``mcx_drr_dir``, routed, cb88d14, "5,350", none, Equal, 9
   ``mcx_egress``, routed, 7856c21, "18,404", none, Equal, 9
   ``mcx_esp_cells``, routed, 7856c21, "6,945", none, Equal, 2
   ``mcx_esp_finish``, routed, 7856c21, "34,022", 1, Equal, 8
   ``mcx_esp_finish_bank``, routed, 7856c21, "23,779", none, Equal, 7
   ``mcx_esp_hdr``, routed, eba148f, "10,125", none, Equal, 21
   ``mcx_esp_icv_place``, routed, 7856c21, "4,650", none, Equal, 2
   ``mcx_esp_patch``, routed, 7856c21, "33,373", none, Equal, 19
   ``mcx_esp_reader``, routed, 7856c21, "18,961", 1, Equal, 8
   ``mcx_event_wr``, routed, 7856c21, "18,761", none, Equal, 6
   ``mcx_ffs_from``, routed, 7856c21, 857, none, Equal, 1
   ``mcx_fifo``, routed, 7856c21, 183, none, Equal, 1
   ``mcx_fifo_ram``, routed, 7856c21, "2,851", 1, Equal, 2
   ``mcx_gf128_mul``, routed, 7856c21, "33,501", none, Equal, 6
   ``mcx_ghash_stream``, routed, 7856c21, "13,124", none, Equal, 3
   ``mcx_hpow``, routed, 7856c21, "43,407", 1, Equal, 17
   ``mcx_ingress_wr``, routed, eba148f, "41,310", 1, Equal, 6
   ``mcx_key_expand``, routed, 7856c21, "11,336", none, Equal, 3
   ``mcx_mshr``, routed, eba148f, "61,516", 1, Equal, 7
   ``mcx_parser``, routed, eba148f, "123,946", 1, Equal, 32
   ``mcx_poly_mul``, routed, 7856c21, "59,147", none, Equal, 32
   ``mcx_ram_1r1w``, routed, 7856c21, 623, none, Equal, 1
   ``mcx_ram_sp``, routed, 7856c21, 101, none, Equal, 0
   ``mcx_reg_slice``, routed, 7856c21, 83, none, Equal, 1
   ``mcx_regs``, routed, 7856c21, "5,785", none, Equal, 5
   ``mcx_sched_lists``, routed, eba148f, "68,775", 3, Equal, 43
   ``mcx_seq_out``, routed, 7856c21, "38,392", 1, Equal, 22
   ``mcx_seq_window``, routed, 7856c21, "39,341", none, Equal, 18
   ``mcx_spi_lookup``, routed, eba148f, "22,200", 1, Equal, 8
   ``mcx_stats_counters``, routed, cb88d14, "43,822", 1, Equal, 113
   ``mcx_stats_summary``, routed, 7856c21, "18,630", none, Equal, 9
   ``mcx_token_bucket``, routed, cb88d14, "30,193", none, Equal, 113
   ``mcx_xbar``, routed, 7856c21, "49,062", none, Equal, 11

All 62 routed netlists are proved equal to their RTL, the largest
(``mcx_dispatch``, 138,742 cells) in 42 s. The equivalence step of the first
run took 13 minutes of wall time with nothing beside it, that of the second
24 minutes and that of the third 4 minutes. Release 1.0 was proved in the same way, every block against
the RTL of the release commit.

The changed-gate check ran on the smallest passed block with a gate of each
run, ``mcx_arb_prio`` in the first, ``mcx_dispatch_handoff`` in the second and
``mcx_cache_decide`` in the third. The first ``AND2x2`` of the block was
replaced by an ``OR2x2`` in a copy of the routed netlist, and the checker found
the difference in 1 s, 5 s and 4 s. In an earlier
run the checker gave no answer within 1,216 s on a changed gate in
``mcx_parser``, so a changed gate in a block of that size can go unreported.

In the run of commit ``0a49a46`` the checker gave no answer on
``mcx_dispatch``, because synthesis had removed two register-file macros of
the dispatch check queue that held only bits of the destination address,
which nothing reads after the queue, while the reference kept them and the
checker found no partner for them. The check queue no longer stores the
address (commit ``1ddcf80``), and the block is proved equal above.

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

   "Full netlist of commit ``eba148f``, lanes kept (``make synth``), ``make gls``", "6,145,556", Pass, "18, 7,444", 48 s, "7,201 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_chacha_outbound``", "6,145,556", Pass, "18, 8,564", 144 s, "8,731 MiB"
   "Full netlist of commit ``e5d5aa6``, lanes kept (``make synth``), ``make gls`` in ``make pnr`` of commit ``7856c21``", "6,093,181", Pass, "18, 9,182", 105 s, "6,921 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_chacha_outbound`` in ``make pnr``", "6,093,181", Pass, "18, 7,948", 110 s, "7,273 MiB"
   "Full netlist of the release (commit ``aa7b604``), lanes kept (``make synth``), ``make gls``", "4,311,197", Pass, "18, 9,678", 102 s, "5,247 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_inbound``", "4,311,197", Pass, "18, 7,321", 65 s, "5,165 MiB"
   "Full netlist of commit ``a1c743f``, lanes kept, ``make gls`` in ``make pnr``", "4,308,505", Pass, "18, 9,678", 77 s, "5,197 MiB"
   "Full netlist of earlier RTL, lanes and cache kept, ``make gls``", "4,286,941", Pass, "18, 9,678", 91 s, "6,274 MiB"
   "The same, ``make gls GLS_TEST=top_smoke_inbound``", "4,286,941", Pass, "18, 7,321", 105 s, "5,562 MiB"
   "RTL with ``mcx_esp_frame`` in gates, ``make gls-rtl``", "876,582 (six copies of 146,097)", Pass, "18, 9,678", 75 s, "1,836 MiB"
   "RTL, ``make gls-rtl``", -, Pass, "18, 9,678", 33 s, 690 MiB

The first two rows ran on the netlist of the latest ``make synth``
(``doc/synthesis.rst``), whose RTL is the current one, one after the other
with three threads, beside ``.ci/run``. A first run of the second test beside
it was stopped by the machine for lack of memory and was run again. The next two rows are the
last steps of the ``make pnr`` run of commit ``7856c21``, on the netlist of
``make synth`` of commit ``e5d5aa6``. The two rows after them ran the netlist
of the release commit in the same way, and the seventh the netlist of commit
``a1c743f``, before the key schedule and drop summary fixes, as the last step
of ``make pnr``. The other rows are of earlier RTL: a synthesis run with
``mcx_sa_cache`` built once as well as the lanes, and two ``make gls-rtl``
runs.

Each row is seed 1 of its test. ``top_smoke_outbound`` carries six outbound
frames and ``top_smoke_inbound`` six inbound ones, and both read the counters
back. ``top_smoke_chacha_outbound`` is the outbound smoke test on a
ChaCha20-Poly1305 SA. Because the cell models run without delays, these runs show that the
netlist leaves reset with every control known and carries traffic as the RTL
does, and say nothing of timing.

To show that the port check finds an unknown output, the flop of
``s_axil_bvalid`` in a netlist of ``mcx_regs`` was given its own output as
its next state, so that it keeps the unknown value of power-up. With that
unit in gates ``make gls-rtl`` failed. The port check reported
``s_axil_bvalid`` unknown from the first edge after reset and counted 179,320
unknown control values in 39,981 cycles, and the test stalled on its first
AXI4-Lite write until the watchdog ended it at 40,000 cycles.
