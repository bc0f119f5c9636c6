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
reports, and ``summary.txt`` with the figures of the table below. A run fails
when a source does not build or when the clock is missed.

The following make variables change a run:

.. csv-table::
   :header: Variable, Default, Meaning
   :widths: 25, 25, 50

   ``SYNTH_TOPS``, all, "Unit tops that ``make synth-units`` builds, separated by spaces."
   ``SYNTH_THREADS``, ``nproc``, Threads of one run.
   ``SYNTH_MEMORY_MAX_BITS``, "4,096", Largest array that is built from registers. A larger array stops the run.
   ``SYNTH_KEEP``, "``mcx_gcm_lane``, ``mcx_sa_cache``", "Modules of ``mcx_top`` that are built once for all their instances, with their ports kept."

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
times. The six copies come to 128 rows of 80 bits each, twelve
``fakeregfile_128x64`` tiles of 275 µm² (3,302 µm²), for 10,560 bits of
state. A RAM has no reset, so each array also needs a flag per row that marks
it cleared, and every copy needs a bypass of the write made on the edge of its
read. The flop file, whose default parameters are those of the cache, takes
8,671 µm² as a unit top (the table below), so the split form would save about
5,000 µm², 0.5 % of the engine.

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
   Clock uncertainty, 50 ps
   "Clock tree delay (engine clock, ideal latency; port clock, source latency)", 60 ps
   Input delay (maximum / minimum), 20 % / 2 % of the period
   Output delay (maximum / minimum), 20 % / 0 of the period
   Input drive, ``BUFx2_ASAP7_75t_R``
   Output load, 2 fF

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

Results of the units
--------------------

The unit figures were measured with ``make synth-units
SYNTH_MEMORY_MAX_BITS=32768`` and the full design with ``make synth
SYNTH_MEMORY_MAX_BITS=32768``. Area is in square micrometres and includes the
macros. The worst path is given by the names of its start and end in the
netlist, where ``/`` separates a module that is built once.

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
   ``mcx_sa_cache``, 276327, 61187, 233948, 17, ``d_item[17]``, ``u_tenants.pending_nonzero[51]``, ``make synth-units``
   ``mcx_cmd_mgr``, 89754, 14407, 11983, 18, ``cpl_cons[0]``, ``u_exec.status[6]``, ``make synth-units``
   ``mcx_buf``, 159732, 37873, 116444, 50, ``release_in[2].valid``, ``u_admission.above_min[10]``, ``make synth-units``
   ``mcx_esp_hdr``, 8090, 2092, 1161, 93, ``in_ctx[3068]``, ``v6_partial[19]``, ``make synth-units``
   ``mcx_esp_frame``, 146971, 26140, 20003, 78, ``run_pointer[0]``, ``u_writer.block_sum_q[17]``, ``make synth-units``
   ``mcx_seq_replay``, 43450, 7160, 84526, 40, ``fill.seq[0]``, ``u_out.write_1_word[42]``, ``make synth-units``
   ``mcx_commit``, 83899, 18572, 17236, 16, ``net_release.started_tag[0]``, ``succ[165][1]``, ``make synth-units``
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
   ``mcx_top``, 3834713, 674354, 1016770, -540, ``u_cache/s_mshr_index[0]``, ``u_cache/u_tags.ages[35][3]``, ``make synth`` (first run)
   ``mcx_top``, 3849161, 678377, 1018700, -418, ``u_cache/s_mshr_index[2]``, ``u_cache/u_tenants.occupancy[42][10]``, ``make synth SYNTH_MEMORY_MAX_BITS=32768`` (second run)
   ``mcx_top``, 4269815, 674369, 1065235, -20, ``u_lookup_merge.u_slice.out_data[410]``, ``u_cache/lookup.desc[410]``, ``make synth SYNTH_MEMORY_MAX_BITS=32768`` (third run)
   ``mcx_top``, 4265897, 677212, 1070010, -19, ``u_buf.u_pkt_buf.u_xbar.ack_q[4][1]``, ``g_lane[4].u_lane/rd.req_ack[1]``, "``make synth`` with lanes and cache built once (fourth run)"
   ``mcx_top``, 4257533, 676623, 1068785, -167, ``rst_n``, ``g_lane[4].u_lane/rst_n``, "``make synth SYNTH_KEEP=mcx_gcm_lane`` (fifth run)"
   ``mcx_top``, 4264802, 677175, 1066535, -12, ``g_lane[*].u_lane/u_frame.u_reader.slot_page[20]``, ``g_lane[*].u_lane/rd.req_page[20]``, "``make synth SYNTH_KEEP=mcx_gcm_lane`` with a reset register at each lane border (sixth run)"

Findings
--------

The full design holds no register array above the default limit of 4,096
bits, apart from the pin count file described above, so ``make synth`` runs
without raising it. The arrays that stopped it before were placed as follows.

.. csv-table::
   :header: Array, Size (bits), Placement
   :widths: 40, 20, 40

   ``u_cache/u_read.u_tags.pins``, "10,560", "Flop register file ``mcx_regfile``, the exception above"
   ``u_sched.u_dispatch.u_check_queue``, "8,888", "RAM FIFO ``mcx_fifo_ram``"
   ``u_sched.u_dispatch.u_key_queue`` prefetch buffer, "7,299", "Slices under the limit inside ``mcx_fifo_ram``"
   ``u_buf.g_writer[*].u_writer.u_cells``, "8,216 each", "Column slices under the limit inside ``mcx_fifo``"

The first run found the paths below, and each has since been given the
register stage listed. The second run missed by 418 ps on the path from the
cache's MSHR index register to the per-tenant occupancy counters. The cache
then stopped stalling its decision stage, precomputes the victim and slot in
its read stage, registers its tenant counter and pin updates and takes lookup
ready from a skid register. The third run missed by 20 ps on three paths that
cross the border of a module built once (``u_lookup_merge`` into
``u_cache/lookup.desc``, ``lane_done.done`` and ``dispatch.resp_ctx``). Each
of them now starts or ends in a register at that border, which leaves the
first-beat latency of a 1,500-byte outbound frame at 96 cycles
(``top_latency_1500``).

The fourth run, with these registers and the default array limit, missed by
19 ps on four paths across the borders of the lanes and the cache, which are
built once for all their places. Each started at a register right at the
border and arrived 120 to 145 ps after the edge, and on the receiving side each
port leads to a few gates and a register (the read acknowledge and link
response of the ESP reader, the context answer of the command manager, the
sequencing answer of the cache write-back), or to the crossbar, which meets
with the full 20 % port budget as a unit. The miss is the estimate's share of
the border, not the path. A module that is built once is built for the time
that the estimate leaves it at its ports, and over four million cells the
paths across its border are not timed as a whole.

The fifth run built only the lanes once (``SYNTH_KEEP=mcx_gcm_lane``), so the
borders of the cache were timed with the rest, and met every one of them. It
missed by 167 ps on the reset port into each lane, because the lanes' reset
tree then started at the port. The sixth run added a reset register at the
border of each lane and released the other units on the same edge, and missed
by 12 ps only on the page of a read request, from the ESP reader's slot
register to the lane's border, which the lane was built to deliver by 122 ps
and which arrived at 133 ps. It took 2,070 s of CPU time and 13.1 GB on six
threads. That reset register was taken out again, because its power-up value
lets the checkers inside the lanes fire at the first clock edge in Verilator
before the reset has reached them. The current RTL therefore has the reset of
the fourth run, and ``make synth`` builds the lanes and the cache once, as it
did. No run has been made of exactly the current RTL, which has gained the
blocked-SA store of the cache and the splits for layout since the fourth run.

To close the clock, the reset register at the lane border needs checkers that
wait for the first reset, and the crossbar's bank match must be shortened,
because a register there would add a cycle to every buffer read and
``top_latency_1500`` measures exactly its limit of 96 cycles.

.. csv-table::
   :header: Path, Start, End, Fix
   :widths: 20, 25, 25, 30

   Cache LRU update (540 ps), "MSHR index register read in ``rtl/cache/mcx_cache_decide.sv``", "``ages`` write in ``rtl/cache/mcx_cache_tags.sv``", "Done: ``touch`` and ``touch_slot`` are registered, so the age update runs one cycle after the decision."
   Cache fill to lifetime table, "Read pointer of the MSHR done queue in ``u_mshr.u_buffer`` (``rtl/common/mcx_fifo.sv``)", "``ram_waddr = load_addr`` in ``rtl/stats/mcx_stats_rmw.sv``, which fans out to 63 macro pins", "Done: a ``mcx_reg_slice`` sits on the load port of ``u_rmw`` in ``rtl/stats/mcx_stats_life_in.sv``."
   Dispatch key slot to lane, "``key_slot`` register in ``rtl/sched/mcx_dispatch.sv``, put on the job", "Key slot bits of ``lane_job.job`` (1047 and 1048) inside every ``mcx_gcm_lane``", "Done: the lane registers its whole job input, so the slot check and the framer's queued-block count start from lane flops. The miss was 46 ps at the lane border."
   Lookup merge into the cache, "``u_lookup_merge.u_slice.out_data`` in ``rtl/top/mcx_desc_merge.sv``", "``u_cache/lookup.desc``, on into the set hash and the tag RAM address in ``rtl/cache/mcx_cache_read.sv``", "Done: ``mcx_cache_skid`` registers the lookup and retry descriptors at the cache border in a ``mcx_reg_slice``, with ready from a flop. The miss was 20 ps."
   Lane result to commit, "``lane_done.done`` at the border of every ``mcx_gcm_lane``", "Result register behind the round-robin arbiter of ``rtl/commit/mcx_commit_lanes.sv``, whose grant went back into the lane as ``done_ready``", "Done: commit holds each lane result in a register of its own, with ready from a flop, and arbitrates among the held results."
