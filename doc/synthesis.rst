Synthesis
=========

The engine is synthesized at the slow ASAP7 corner (SS) for its single 425 MHz
clock, a period of 2,353 ps. Only RVT standard cells are used, and the cells
that the layout flow does not place (the smallest drive strengths, scan
flip-flops and clock gates) are excluded. The RAM macros (``fakeram7_*`` and
``fakeregfile_*``) are taken as black boxes from their Liberty files, so their
behavioral models in ``rtl/macros.f`` are never built. Every register keeps the
polarity of the RTL, so that the netlist can later be proved equal to it.

The tool and its script are described in ``tools/README.rst``. The constraints
are in ``syn/mcx.sdc`` and are shared by synthesis and layout.

Running it
----------

You synthesize the full design with ``make synth`` and every unit top listed in
``rtl/*/tops`` with ``make synth-units``. Each top gets a folder of its own,
``build/synth/<top>``, which holds the netlist, the log with its timing
reports, and ``summary.txt`` with the figures of the tables below, the five
worst paths of the estimate and every path of the estimate that fails. A run
fails when a source does not build or when the clock is missed. The netlist
is written in both cases, so you can run ``make gls`` on a netlist that misses
the clock.

The following make variables change a run:

.. csv-table::
   :header: Variable, Default, Meaning
   :widths: 25, 25, 50

   ``SYNTH_TOPS``, all, "Unit tops that ``make synth-units`` builds, separated by spaces."
   ``SYNTH_THREADS``, ``nproc``, Threads of one run.
   ``SYNTH_MEMORY_MAX_BITS``, "4,096", Largest array that is built from registers. A larger array stops the run.
   ``SYNTH_KEEP``, ``mcx_gcm_lane``, "Modules of ``mcx_top`` that are built once for all their instances, with their ports kept, separated by commas."

The limit of 4,096 bits is the one of the layout flow, because arrays above
it belong behind the RAM wrappers of ``rtl/common``. To time a unit that still
holds a larger register array, raise the limit on the command line, for
example ``make synth-units SYNTH_MEMORY_MAX_BITS=32768``.

Register file exception
-----------------------

One array above the limit stays in flops: the pin counts of the context cache,
1,056 words of 10 bits (10,560 bits) in ``u_cache/u_read.u_tags.u_pins``. They
sit behind the register file wrapper ``mcx_regfile`` of ``rtl/common``, whose
words are registers of their own, so synthesis does not count the file against
the limit. No other array may use this wrapper without an entry in this
section.

The counts take four accesses in every cycle, each at an address of its own.

.. csv-table::
   :header: Access, Stage, Address, Port of ``mcx_regfile``
   :widths: 30, 25, 20, 25

   Read of the eight counts of a set, Read stage, ``read_set``, ``row_addr``
   Read of one count, Decision stage, ``pins_slot``, ``read_addr[0]``
   Add of a decision (read and write), One cycle after the decision, ``pin_add_slot``, ``read_addr[1]`` and ``write_addr[1]``
   Unpin (read and write), One cycle after the unpin arrives, ``pin_drop_slot``, ``read_addr[2]`` and ``write_addr[0]``

The RAM macros have one read and one write port, so one array of counts cannot
take the two writes. If each count is split into a sum of adds and a sum of
unpins, held in two arrays whose difference is the count, each array has a
single writer. Each array still has three readers in every cycle (the set row,
the decision slot and the read of its own update), so it must be held three
times. The six copies come to 128 rows of 80 bits each. The 1R1W wrapper
tiles them from ``fakeregfile_64x64`` (two rows and two columns of tiles for
each copy), 24 tiles of 229 µm² (5,504 µm²) for 10,560 bits of state. A RAM has no reset, so each array also needs a flag per row that marks
it cleared, and every copy needs a bypass of the write made on the edge of its
read. The flop file, whose default parameters are those of the cache, takes
8,671 µm² as a unit top (the table below), so the split form would save about
3,200 µm², 0.3 % of the engine.

Two copies would be enough if the read stage handed the counts of its set to
the decision stage, which would then fold every add and unpin in flight into
them. That moves the pin bookkeeping into the cache pipeline, where the cache
checkers read the counts by slot, so the counts stay in flops for now.

Constraints
-----------

Every data port has a maximum and a minimum delay, so that setup and hold can
both be checked at the ports. The delays are given against a virtual port clock
(``clk_ports``) of the same period, which stands for the registers of the
neighbouring units. Those registers sit behind a clock tree too, so the port
clock carries the expected tree delay as source latency and the engine clock
the same delay as ideal latency until its tree is built. In layout the port
clock follows the block's own tree (``doc/layout.rst``).

.. csv-table::
   :header: Constraint, Value
   :widths: 50, 50

   Clock period, "2,353 ps"
   "Clock uncertainty, setup", 50 ps
   "Clock uncertainty, hold", 10 ps
   "Clock tree delay (engine clock, ideal latency; port clock, source latency)", 60 ps
   Input delay (maximum / minimum), 20 % / 2 % of the period
   Output delay (maximum / minimum), 20 % / 0 of the period
   Input drive, ``BUFx2_ASAP7_75t_R``
   Output load, 2 fF

Hold takes the smaller uncertainty because jitter does not enter a hold
check, which launches and captures on the same edge.

The port budgets fit a unit whose neighbours launch and capture in registers.
A path from an input straight to an output (a ``ready`` that follows a
``valid``, for example) therefore has 60 % of the period for its logic.

Slack
-----

The worst slack in the table is the synthesis estimate of the layout. It
counts wires, the clock tree and the buffers that the layout adds to nets of
large fan-out. The plain timing report in each log takes ideal clocks and
unbuffered nets, so it shows large negative slack where a single gate drives
the address pins of many macro tiles. Such a net is buffered during placement,
and the estimate is the figure to compare.

Full design
-----------

The latest run of the full design (commit ``eba148f``, whose RTL is that of
the current main) meets the clock of 2,353 ps in the estimate with 3.9 ps to
spare. It built the lanes once, as every run does by default. The worst paths
run from the lane's finish stage to its ``lane_done`` port, as in release 1.0.

.. csv-table::
   :header: Figure, Value
   :widths: 40, 60

   Commit, ``eba148f``
   Make target, ``make synth SYNTH_THREADS=4``
   Cells, "6,145,556"
   Registers, "1,022,468"
   Area (µm²) with macros, "1,416,443"
   Worst slack of the estimate, 3.9 ps
   Worst path, "``u_frame.u_writer.u_finish.finish_job[113]`` to the ``lane_done.done[38]`` port in ``mcx_gcm_lane``"
   Paths of the estimate with negative slack, 0
   Run time, "606 s, beside the layout of the changed blocks"
   Peak memory, 16.6 GB

The five paths of least slack are listed below, in ps.

.. csv-table::
   :header: Slack, Module, Start, End
   :widths: 10, 18, 36, 36

   3.9, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_job[113]``, ``lane_done.done[38]`` (port)
   4.0, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_job[115]``, ``lane_done.done[40]`` (port)
   4.3, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_job[116]``, ``lane_done.done[41]`` (port)
   4.4, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_job[112]``, ``lane_done.done[37]`` (port)
   5.7, ``mcx_gcm_lane``, ``rst_n`` (port), ``lane_rst_n``

The RTL of this run differs from that of the run before it (commit
``d8a56a6``, 6,096,863 cells, 3.8 ps to spare on the same path) in the
context cache (lines named by their record's tenant, follower MSHRs and their
splices), the routing header read of the parser with the checksum adjustment
of the ESP header, and the dispatch checks of an unread routing header and of
the outbound sequencing read. None of their paths is among the five worst.

Two runs before those missed the clock, on RTL that has since changed as below.

* The first run with the ChaCha20-Poly1305 lanes (commit ``14d7f54``, ``make
  synth SYNTH_THREADS=4``, 666 s, 6,097,457 cells, 16.4 GB) missed by
  206.4 ps. All four paths listed ran in the packet buffer, from the read
  pointer of the network ingress writer's request FIFO through the grant and
  the 64-way select of the granted tenant's page counts to the count of pages
  above the minimums in admission. The path had not changed since release 1.0,
  but the engine is about a quarter larger, so the estimate gives it longer
  wires. Admission now counts those pages one cycle late and adds the
  registered change where the count is read (commit ``8e62bee``). The grant
  tenant's part of the change is one bit, taken after the release and
  TENANT_SET terms, so the 64-way select no longer feeds a sum. The count that
  admission and its checker see is still exact.
* The run of commit ``8e62bee`` (``make synth SYNTH_THREADS=4``, 1,396 s beside
  simulations, 6,094,013 cells) missed by 5.7 ps on one path of the replay
  pre-check, from the inferred sequence number to the replay verdict, through a
  64-bit subtraction and a 64-bit compare, which had not changed since release
  1.0. The inference stage now also computes the window top less its size, and
  the check stage only compares (commit ``e5d5aa6``).

The commits between ``8e62bee`` and ``e5d5aa6`` also took latency cycles back in
the parser, at release and in egress read. ``make synth-units`` gave the
changed units 4 ps (``mcx_parser``), 11 ps (``mcx_commit``) and 8 ps
(``mcx_egress``) of slack on their own, and none of their paths is among the
five worst of the full run.

The run of release 1.0 built only the lanes once (the default of
``SYNTH_KEEP``), with the default array limit of 4,096 bits and the
constraints of ``syn/mcx.sdc``. It ran with six threads on commit
``aa7b604``, whose RTL is that of commit ``3a7b0f5``, release 1.0. The engine
meets the clock of 2,353 ps in the estimate with 4.7 ps to spare.

.. csv-table::
   :header: Figure, Value
   :widths: 40, 60

   Commit, "``aa7b604`` (RTL of ``3a7b0f5``)"
   Make target, ``make synth SYNTH_THREADS=6``
   Cells, "4,311,197"
   Registers, "688,623"
   Area (µm²) with macros, "1,141,937"
   Worst slack of the estimate, 4.7 ps
   Worst path, "``u_frame.u_writer.u_finish.u_write_fifo.read_pointer`` to the ``wr.cell_sel`` port in ``mcx_gcm_lane``"
   Paths of the estimate with negative slack, 0
   Run time, "600 s (1,159 s of CPU time), beside the layout and equivalence steps of ``make pnr``"
   Peak memory, 14.8 GB

The netlist holds 1,149 RAM macros (779 ``fakeregfile_64x64``, 236
``fakeregfile_32x46``, 122 ``fakeram7_256x256`` and 12
``fakeram7_2048x39``). The five paths of least slack are listed below, in ps.

.. csv-table::
   :header: Slack, Module, Start, End
   :widths: 10, 18, 36, 36

   4.7, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.u_write_fifo.read_pointer``, ``wr.cell_sel`` (port)
   5.3, ``mcx_gcm_lane``, ``rst_n`` (port), ``lane_rst_n``
   8.9, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.done_icv_ok``, ``lane_done.done[33]`` (port)
   9.1, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.done_pad_ok``, ``lane_done.done[32]`` (port)
   11.8, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_job[116]``, ``lane_done.done[41]`` (port)

The run of commit ``ace9c8f`` (RTL of ``179ed65``, the key schedule fix
before the drop summary fix) met with 4.4 ps to spare (599 s, 4,306,707
cells), on a path from a read row register of the replay window RAM to the
window pre-check (``u_seq.u_window.u_precheck.check_seq[32]``) in
``mcx_top``. Neither RTL change touched these paths, so the run-to-run
spread of the estimate on the smallest slacks is a few picoseconds. The runs
before them were three runs on three commits in a row, each of which changed
the RTL as below.

* Commit ``0a49a46`` added a copy of the two verdict flops of the lane's
  finish stage that drives only the ``lane_done`` port. Its run (``make synth
  SYNTH_THREADS=6``, 390 s, 4,308,067 cells, 688,593 registers) met with
  5.3 ps to spare on the same worst path as above, and the verdict path that
  had failed the run on ``2e57aaf`` by 3.2 ps met by 9.1 ps. The copy is
  loaded every cycle from the verdict flop, which is written five or more
  cycles before commit reads the result, so the port carries the same value.
* Commit ``1ddcf80`` took the destination address out of the dispatch check
  queue, because it is checked before the queue and read nowhere after it.
  Synthesis had removed the two register-file macros of the queue that held
  only address bits, which the equivalence checker could not pair with the
  RTL. Its run (422 s, 4,302,302 cells) missed by 98.7 ps on one path, from
  the read slot of the sequencing output stage (``u_seq.u_out.read_slot_q``)
  to the lease-end arm of the dispatch decision
  (``u_sched.u_dispatch.u_decide.arm_valid``). The path ran through the
  forwarded sequence number into a 64-bit subtraction built as a chain of
  full adders, and in the run on ``0a49a46`` it had not been among the five
  worst.
* Commit ``a1c743f`` (5.3 ps to spare, 4,308,505 cells) tests the lease end on the difference
  split at bit 4: a
  4-bit subtraction gives the low part and its borrow, and the high part is
  zero when the high parts are equal or differ by one, which equalities and
  reductions decide. A SAT proof in Yosys showed the split test equal to
  the subtraction for all 64-bit values. It ran once, on a copy of the
  expressions, and is not kept in the repository or in ``make formal``. The
  path is gone from the five worst.

The run before these three, with four threads on commit ``2e57aaf`` (which adds to the
run on ``898946e`` below the ESP reader's registers for the cell response at
the lane border, the lease holds of the scheduler, the overflow-line cap of
the cache and the staged release and commit of one SA), gave the figures
below.

.. csv-table::
   :header: Figure, Value
   :widths: 40, 60

   Commit, ``2e57aaf``
   Make target, ``make synth SYNTH_THREADS=4``
   Cells, "4,279,543"
   Registers, "686,500"
   Area (µm²) with macros, "1,139,554"
   Worst slack of the estimate, -3.2 ps
   Worst path, "``u_frame.u_writer.u_finish.finish_pad_ok`` to ``lane_done.done[32]`` (port) in ``mcx_gcm_lane``"
   Paths of the estimate with negative slack, 1
   Run time, "889 s (1,150 s of CPU time)"

Its only failing path left the lane from the flop of the finish stage that
held the padding verdict, through the inverter on its inverted output, and
missed by 3.2 ps, while its neighbour ``finish_icv_ok`` met by 3.1 ps. Commit
takes both bits into a held result register, so both sides of the border were
flops already, but the verdict flop also fed its own hold multiplexer.

The run before it, with two threads on commit ``898946e`` (whose crossbar
registers the bank requests and the window head of every output at its border
and whose ESP reader registers the link response at the lane border), gave
the figures below. A run of the same commit with four threads was stopped by
the system after 721 s, when the machine ran out of memory beside other jobs,
and gave no result.

.. csv-table::
   :header: Figure, Value
   :widths: 40, 60

   Commit, ``898946e``
   Make target, ``make synth SYNTH_THREADS=2``
   Cells, "4,275,626"
   Registers, "678,223"
   Area (µm²) with macros, "1,135,688"
   Worst slack of the estimate, -41 ps
   Worst path, "``u_buf.u_pkt_buf.u_xbar.resp_valid_q[4]`` to ``g_lane[4].u_lane/rd.resp_valid``"
   Paths of the estimate with negative slack, 6
   Run time, "2,769 s (1,167 s of CPU time)"
   Peak memory, 11.7 GB

The netlist of that run held 1,151 RAM macros, as the earlier runs (779
``fakeregfile_64x64``, 238 ``fakeregfile_32x46``, 122 ``fakeram7_256x256``
and 12 ``fakeram7_2048x39``). Every failing path of the estimate is listed
below, with slack in ps. The module is the one whose estimate holds the path.

.. csv-table::
   :header: Slack, Module, Start, End
   :widths: 10, 18, 36, 36

   -41.4, ``mcx_top``, ``u_buf.u_pkt_buf.u_xbar.resp_valid_q[4]``, ``g_lane[4].u_lane/rd.resp_valid``
   -19.7, ``mcx_top``, ``u_buf.u_pkt_buf.u_xbar.resp_slot_q[2][0]``, ``g_lane[2].u_lane/rd.resp_slot[0]``
   -8.5, ``mcx_top``, ``u_buf.u_pkt_buf.u_xbar.resp_slot_q[5][2]``, ``g_lane[5].u_lane/rd.resp_slot[2]``
   -7.0, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_pad_ok``, ``lane_done.done[32]`` (port)
   -6.9, ``mcx_top``, ``u_buf.u_pkt_buf.u_xbar.resp_slot_q[2][2]``, ``g_lane[2].u_lane/rd.resp_slot[2]``
   -0.03, ``mcx_gcm_lane``, ``u_frame.u_writer.u_finish.finish_icv_ok``, ``lane_done.done[33]`` (port)

The paths of the bank request and the link response, which failed the run
before by 32 ps and 12 ps, no longer appear, because each now ends at a flop
on the receiving side. The misses moved to the next borders of the same kind.
Each is one flop and one inverter on the sending side, and the estimate lets
the lane ports take the cell response only 93 ps after the crossbar's flop,
because inside the lane the slot select of the response fans out to the
4,096 data bits of the read slots. Since commit ``614a251`` the ESP reader
takes the response valid, slot and data into flops of its own at the lane
border, so the select starts from lane flops, and the run on ``2e57aaf``
above shows these paths closed.

The two ``lane_done`` bits leave the lane from flops of the finish stage, and
commit takes them into a held result register with an enable, so both sides
of that border are registers already. They arrive 141 ps and 148 ps after the
edge against the 141 ps that the estimate leaves them, and ``finish_pad_ok``
drives its own enable feedback as well as the port.

The two earlier runs below were made with six threads on earlier RTL. The
first built the lanes and the cache once, the second only the lanes.

.. csv-table::
   :header: Figure, Lanes and cache built once, Lanes built once
   :widths: 30, 35, 35

   Commit, ``4a74070``, ``3fcaac0``
   Make target, "``make synth SYNTH_THREADS=6 SYNTH_KEEP=mcx_gcm_lane,mcx_sa_cache``", ``make synth SYNTH_THREADS=6``
   Cells, "4,286,941", "4,281,567"
   Registers, "678,462", "678,402"
   Area (µm²) with macros, "1,136,149", "1,136,021"
   Worst slack of the estimate, -36 ps, -32 ps
   Worst path, "``release_q`` to ``u_cache/rst_n``", "``u_frame.u_reader.slot_bank[13]`` to ``rd.req_bank[13]`` in ``mcx_gcm_lane``"
   Paths of the estimate with negative slack, 14, 8
   Run time, "937 s (1,726 s of CPU time)", "710 s (1,729 s of CPU time)"
   Peak memory, 13.6 GB, 13.7 GB

The run on ``3fcaac0`` missed on the registered bank request of every lane's
ESP reader into the crossbar (``slot_bank`` to ``rd.req_bank``, 32 ps) and on
the buffer's registered link response into each lane (``walk_resp_valid`` to
``link.rd_resp_valid``, 12 ps). The crossbar needed the bank request by
108 ps and the lanes the link response by 114 ps.

The run on ``4a74070`` missed by 36 ps on 14 paths. Four of them were the bank
request of the lanes, 25 ps short. Seven were border paths of the same kind at
the cache, from its context and blocked answers (``dispatch.resp_ctx``,
``cmd.resp_ctx``, ``cmd.resp_blocked``) and from the context of the command
manager into it (``cmd.req_ctx``). The worst was the reset of the cache, which
takes the release register of the top (``release_q``) while ``rst_n`` masks
several of its outputs through gates, so its port needed the reset by 255 ps
and got it at 291 ps. The last two ran from ``events.ready``, which reaches
the cache at 1,274 ps, to the write-back wait index of its MSHRs. None of the
paths at the cache appear when the cache is built with the logic around it.

The estimate reports at most four paths of each kind in each module, so more
paths of these kinds can fail than are listed.

Gate-level simulation
---------------------

The netlists of both runs were simulated with ``make gls``, from unknown values
in every register and without delays. A run passes when the test passes and
the port check finds every control output known from the first reset on and
low during reset. The tests take their default ``GLS_NETLIST``, the netlist
that ``make synth`` wrote on the commit given.

.. csv-table::
   :header: Commit, Test, Make target, Result, "Edges in reset, after", Run time, Peak memory
   :widths: 10, 20, 28, 8, 12, 10, 12

   ``4a74070``, ``top_smoke_outbound``, ``make gls``, Pass, "18, 9,678", 91 s, "6,274 MiB"
   ``4a74070``, ``top_smoke_inbound``, ``make gls GLS_TEST=top_smoke_inbound``, Pass, "18, 7,321", 105 s, "5,562 MiB"
   ``3fcaac0``, ``top_smoke_outbound``, ``make gls``, Pass, "18, 9,678", 539 s, "4,918 MiB"
   ``3fcaac0``, ``top_smoke_inbound``, ``make gls GLS_TEST=top_smoke_inbound``, Pass, "18, 7,321", 325 s, "7,438 MiB"

Every test ran on seed 1 only. The runs on ``3fcaac0`` shared the machine with
a full regression, which explains their longer run times. The runs show reset
and function, not timing.

What was not run
----------------

The following checks were not made on these commits.

* No run with more synthesis effort (``--effort 3``), which the tool proposes
  for a miss within 3 % of the period, because it takes three to six times as
  long.
* No timing of the whole design after layout. The layout is done block by
  block (``doc/layout.rst``), and the paths across the borders of the blocks
  are timed only in this estimate.
* No equivalence check of the full netlist. Equivalence is proved on every
  laid out block instead (``make eqcheck``).
* No gate-level run with delays, on another seed or of another test.
* No unit top was synthesized again on these commits but ``mcx_buf`` on
  ``898946e``. The other rows of the unit table below hold earlier
  measurements.

Results of the units
--------------------

The unit figures were measured with ``make synth-units
SYNTH_MEMORY_MAX_BITS=32768``. Area is in square micrometres and includes the
macros. The worst path is given by the names of its start and end in the
netlist. The row of ``mcx_sa_cache`` was measured again on commit
``53e1bac``, whose cache RTL is that of ``3fcaac0``, with the default array
limit (``make synth-units SYNTH_TOPS=mcx_sa_cache``), and so was the row of
``mcx_buf`` on commit ``898946e`` with four threads. No row of
``mcx_gcm_lane`` is given, because its RTL changed after its last unit run.
The row of ``mcx_commit`` was measured again with the default array limit once
releases and commits of one SA were taken from the pick stage.

The rows of ``mcx_parser`` and ``mcx_buf`` were measured again once the stream
interface took the width of the ingress sideband by default. Their earlier rows
(2,848 and 60,932 cells) were of a stub, because the unit tops then kept a
single ``tuser`` bit, so the start-of-frame bit was constant and synthesis
removed most of the parser.

.. csv-table::
   :header: Top, Cells, Registers, Area, Worst slack (ps), Worst path start, Worst path end, Target
   :widths: 12, 8, 8, 8, 8, 22, 22, 12

   ``mcx_parser``, 100467, 35134, 17148, 20, ``u_hdr.u_l3.net_hdr[1]``, ``u_hdr.u_ipv4_sum.g_level[2].node[2][16]``, ``make synth-units``
   ``mcx_classify``, 15687, 4581, 2335, 310, ``held_pkt[17]``, ``u_desc_slice.skid_data[343]``, ``make synth-units``
   ``mcx_spi_lookup``, 19134, 3781, 43052, 55, ``u_table.g_table[0].u_ram.g_macro.g_row[0].g_col[4].u_tile.g_2048x39.u_macro/rd_out[18]``, ``u_insert.group_bucket[0][35]``, ``make synth-units``
   ``mcx_sa_cache``, 291110, 64546, 243582, 20, ``u_read.fwd_slot[2]``, ``u_wb.count[6]``, ``make synth-units SYNTH_TOPS=mcx_sa_cache``
   ``mcx_cmd_mgr``, 89754, 14407, 11983, 18, ``cpl_cons[0]``, ``u_exec.status[6]``, ``make synth-units``
   ``mcx_buf``, 167461, 38155, 119634, 38, ``release_in[0].valid``, ``u_admission.above_min[10]``, ``make synth-units SYNTH_TOPS=mcx_buf``
   ``mcx_esp_hdr``, 8090, 2092, 1161, 93, ``in_ctx[3068]``, ``v6_partial[19]``, ``make synth-units``
   ``mcx_esp_frame``, 146971, 26140, 20003, 78, ``run_pointer[0]``, ``u_writer.block_sum_q[17]``, ``make synth-units``
   ``mcx_seq_replay``, 43450, 7160, 84526, 40, ``fill.seq[0]``, ``u_out.write_1_word[42]``, ``make synth-units``
   ``mcx_commit``, 91828, 19245, 21682, 43, ``net_release.started_tag[7]``, ``u_tags.has_succ[148]``, ``make synth-units SYNTH_TOPS=mcx_commit``
   ``mcx_egress``, 9874, 2911, 3408, 15, ``u_packets.read_pointer[0]``, ``u_rd.used[3]``, ``make synth-units``
   ``mcx_stats``, 56569, 10742, 71096, 13, ``u_sa.u_rmw.u_ram.g_macro.read_row_q[2]``, ``u_sa.u_rmw.s2_next[127]``, ``make synth-units``
   ``mcx_event_wr``, 15999, 3494, 2272, 32, ``produced[0]``, ``produced[14]``, ``make synth-units``
   ``mcx_regs``, 3483, 739, 491, 603, ``rst_n``, ``s_axil_arready``, ``make synth-units``
   ``mcx_axi_master``, 6933, 1843, 1041, 328, ``u_order.read_pointer[0]``, ``event_wr.data_ready``, ``make synth-units``
   ``mcx_ram_sp``, 4, 1, 344, 1535, ``g_macro.g_row[0].g_col[0].u_tile.g_256x32.u_macro/rd_out[0]``, ``rdata[0]``, ``make synth-units``
   ``mcx_ram_1r1w``, 45, 1, 555, 1287, ``g_macro.read_row_q``, ``rdata[0]``, ``make synth-units``
   ``mcx_fifo``, 156, 39, 21, 1320, ``read_pointer[1]``, ``out_data[2]``, ``make synth-units``
   ``mcx_fifo_ram``, 1181, 244, 2368, 880, ``in_valid``, ``stored[10]``, ``make synth-units``
   ``mcx_reg_slice``, 59, 18, 8, 1517, ``out_ready``, ``skid_data[4]``, ``make synth-units``
   ``mcx_regfile``, 57809, 10560, 8671, 223, ``read_addr[25]``, ``read_data[28]``, ``make synth-units``
   ``mcx_arb_rr``, 21, 2, 2, 913, ``req[0]``, ``grant[1]``, ``make synth-units``
   ``mcx_arb_prio``, 6, 0, 0, 1169, ``req[0]``, ``grant[3]``, ``make synth-units``
   ``mcx_ffs_from``, 714, 0, 63, 356, ``start[3]``, ``index[1]``, ``make synth-units``
   ``mcx_crc32``, 268, 0, 42, 3, ``data[0]``, ``crc[7]``, ``make synth-units``

Earlier runs of the full design
-------------------------------

The arrays that stopped earlier runs at the default limit of 4,096 bits were
placed as follows.

.. csv-table::
   :header: Array, Size (bits), Placement
   :widths: 40, 20, 40

   ``u_cache/u_read.u_tags.pins``, "10,560", "Flop register file ``mcx_regfile``, the exception above"
   ``u_sched.u_dispatch.u_check_queue``, "8,888", "RAM FIFO ``mcx_fifo_ram``"
   ``u_sched.u_dispatch.u_key_queue`` prefetch buffer, "7,299", "Slices under the limit inside ``mcx_fifo_ram``"
   ``u_buf.g_writer[*].u_writer.u_cells``, "8,216 each", "Column slices under the limit inside ``mcx_fifo``"

The runs before the two above are listed below, oldest first. They were made
on earlier RTL and show how the misses moved.

.. csv-table::
   :header: Top, Cells, Registers, Area, Worst slack (ps), Worst path start, Worst path end, Target
   :widths: 12, 8, 8, 8, 8, 22, 22, 12

   ``mcx_top``, 3834713, 674354, 1016770, -540, ``u_cache/s_mshr_index[0]``, ``u_cache/u_tags.ages[35][3]``, ``make synth`` (first run)
   ``mcx_top``, 3849161, 678377, 1018700, -418, ``u_cache/s_mshr_index[2]``, ``u_cache/u_tenants.occupancy[42][10]``, ``make synth SYNTH_MEMORY_MAX_BITS=32768`` (second run)
   ``mcx_top``, 4269815, 674369, 1065235, -20, ``u_lookup_merge.u_slice.out_data[410]``, ``u_cache/lookup.desc[410]``, ``make synth SYNTH_MEMORY_MAX_BITS=32768`` (third run)
   ``mcx_top``, 4265897, 677212, 1070010, -19, ``u_buf.u_pkt_buf.u_xbar.ack_q[4][1]``, ``g_lane[4].u_lane/rd.req_ack[1]``, "``make synth`` with lanes and cache built once (fourth run)"
   ``mcx_top``, 4257533, 676623, 1068785, -167, ``rst_n``, ``g_lane[4].u_lane/rst_n``, "``make synth SYNTH_KEEP=mcx_gcm_lane`` (fifth run)"
   ``mcx_top``, 4264802, 677175, 1066535, -12, ``g_lane[*].u_lane/u_frame.u_reader.slot_page[20]``, ``g_lane[*].u_lane/rd.req_page[20]``, "``make synth SYNTH_KEEP=mcx_gcm_lane`` with a reset register at each lane border (sixth run)"

The first run missed by 540 ps on the least-recently-used update of the cache,
and the second by 418 ps from the MSHR index register of the cache to its
per-tenant occupancy counters. The paths below were then given the register
stage listed. The third run missed by 20 ps on three paths that crossed the
border of a module built once, and each of them now starts or ends in a
register at that border. The fourth run missed by 19 ps on four paths across
the borders of the lanes and the cache, each from a register at the border.
The fifth run built only the lanes once and missed by 167 ps on the reset
port into each lane, whose reset tree then started at the port. The sixth run
added a reset register at the border of each lane and missed by 12 ps on the
page of a read request from the ESP reader into the crossbar. That reset
register came back with checkers that wait for the first reset, and the
crossbar now matches on a bank that the reader registers, both in the two runs
above.

.. csv-table::
   :header: Path, Start, End, Fix
   :widths: 20, 25, 25, 30

   Cache LRU update (540 ps), "MSHR index register read in ``rtl/cache/mcx_cache_decide.sv``", "``ages`` write in ``rtl/cache/mcx_cache_tags.sv``", "Done: ``touch`` and ``touch_slot`` are registered, so the age update runs one cycle after the decision."
   Cache fill to lifetime table, "Read pointer of the MSHR done queue in ``u_mshr.u_buffer`` (``rtl/common/mcx_fifo.sv``)", "``ram_waddr = load_addr`` in ``rtl/stats/mcx_stats_rmw.sv``, which fans out to 63 macro pins", "Done: a ``mcx_reg_slice`` sits on the load port of ``u_rmw`` in ``rtl/stats/mcx_stats_life_in.sv``."
   Dispatch key slot to lane, "``key_slot`` register in ``rtl/sched/mcx_dispatch.sv``, put on the job", "Key slot bits of ``lane_job.job`` (1047 and 1048) inside every ``mcx_gcm_lane``", "Done: the lane registers its whole job input, so the slot check and the framer's queued-block count start from lane flops. The miss was 46 ps at the lane border."
   Lookup merge into the cache, "``u_lookup_merge.u_slice.out_data`` in ``rtl/top/mcx_desc_merge.sv``", "``u_cache/lookup.desc``, on into the set hash and the tag RAM address in ``rtl/cache/mcx_cache_read.sv``", "Done: ``mcx_cache_skid`` registers the lookup and retry descriptors at the cache border in a ``mcx_reg_slice``, with ready from a flop. The miss was 20 ps."
   Lane result to commit, "``lane_done.done`` at the border of every ``mcx_gcm_lane``", "Result register behind the round-robin arbiter of ``rtl/commit/mcx_commit_lanes.sv``, whose grant went back into the lane as ``done_ready``", "Done: commit holds each lane result in a register of its own, with ready from a flop, and arbitrates among the held results."
