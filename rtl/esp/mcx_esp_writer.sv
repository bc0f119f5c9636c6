// Output cell writer and finisher

module mcx_esp_writer
  import mcx_pkg::*;
#(
    localparam int unsigned CountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    // Packet whose blocks are arriving
    input  logic            job_valid,
    input  tag_t            job_tag,
    input  logic            job_hold,
    input  dir_e            job_dir,
    input  mode_e           job_mode,
    input  l3_e             job_inner_l3,
    input  pkt_len_t        job_length,
    input  logic     [ 7:0] job_strip,
    input  pkt_len_t        job_body_end,
    input  logic     [ 7:0] job_next_header_offset,
    input  logic     [ 7:0] job_next_header,
    input  logic     [ 7:0] job_ip_len_offset,
    input  logic     [ 7:0] job_ip_csum_offset,
    input  logic     [ 7:0] job_udp_offset,
    input  logic            job_udp_csum_v6,
    input  logic     [15:0] job_csum_seed,
    output logic            run_done,
    output logic            job_done,

    // Output blocks from byte 0 of the frame, up to the ICV
    input  logic                   block_valid,
    output logic                   block_ready,
    input  logic [AES_BLOCK_W-1:0] block_data,
    input  logic [ CountWidth-1:0] block_bytes,
    input  logic                   block_last,

    // Trailer checks, tags and received ICVs, one of each per packet in order
    input  logic                   trailer_valid,
    output logic                   trailer_ready,
    input  logic                   trailer_pad_ok,
    input  logic [            7:0] trailer_next_header,
    input  logic [            7:0] trailer_pad_length,
    input  logic                   tag_valid,
    output logic                   tag_ready,
    input  logic [AES_BLOCK_W-1:0] tag_value,
    input  logic                   icv_valid,
    output logic                   icv_ready,
    input  logic [AES_BLOCK_W-1:0] icv,

    // Pages in chain order
    input  logic  page_valid,
    output logic  page_ready,
    input  page_t page,
    input  logic  page_last,

    mcx_cell_wr_if.source   wr,
    mcx_lane_done_if.source lane_done
);

  localparam int unsigned BANK_SLOTS = 4;
  localparam int unsigned BANK_SLOT_W = $clog2(BANK_SLOTS);
  localparam int unsigned INDEX_W = PAGE_COUNT_W + 1;
  localparam int unsigned SUM_W = 32;

  // Run side to finish side
  logic finish_idle;
  logic handoff;
  logic run_bank;
  logic run_parity;
  page_t tail_page;
  logic [SUM_W-1:0] udp_total;
  logic write_space;
  logic direct_push;
  page_t direct_page;
  logic direct_cell_sel;
  logic [CELL_W-1:0] cell_data;

  // Bank fills from the run side
  logic [1:0] bank_clear;
  logic [1:0] fill_valid;
  logic [BANK_SLOT_W-1:0] fill_slot;
  page_t fill_page;
  logic [INDEX_W-1:0] fill_index;
  logic [1:0] fresh_valid;
  logic [BANK_SLOT_W-1:0] fresh_slot;
  logic [INDEX_W-1:0] fresh_index;
  logic [1:0] page_fix_valid;

  // Banks
  logic [1:0][BANK_SLOTS-1:0] bank_valid;
  logic [1:0][BANK_SLOTS-1:0][CELL_W-1:0] bank_data;
  page_t [1:0][BANK_SLOTS-1:0] bank_page;
  logic [1:0][BANK_SLOTS-1:0][INDEX_W-1:0] bank_index;
  logic [1:0] bank_patch;
  logic [1:0] bank_pop;
  logic [BANK_SLOT_W-1:0] pop_slot;

  // Finish side to the patch
  logic [BANK_SLOTS-1:0][CELL_W-1:0] finish_cells;
  logic [BANK_SLOTS-1:0][INDEX_W-1:0] finish_index;
  logic [BANK_SLOTS-1:0][CELL_W-1:0] header_cells;
  logic [BANK_SLOTS-1:0][CELL_W-1:0] patched_cells;
  logic patch_gather;
  logic patch_sum;
  logic patch_fold;
  logic finish_hold;
  dir_e finish_dir;
  mode_e finish_mode;
  l3_e finish_inner_l3;
  pkt_len_t finish_in_length;
  pkt_len_t finish_length;
  pkt_len_t finish_body_end;
  logic [7:0] finish_strip;
  logic [7:0] finish_next_header_offset;
  logic [7:0] finish_next_header;
  logic [7:0] finish_ip_len_offset;
  logic [7:0] finish_ip_csum_offset;
  logic [7:0] finish_udp_offset;
  logic finish_udp_csum_v6;
  logic [15:0] finish_csum_seed;
  logic [7:0] finish_trailer_header;
  logic [SUM_W-1:0] finish_udp_sum;
  logic [AES_BLOCK_W-1:0] finish_tag;

  assign run_done = handoff;

  // Run side: cells from blocks
  mcx_esp_cells u_cells (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid),
      .job_hold         (job_hold),
      .job_dir          (job_dir),
      .job_mode         (job_mode),
      .job_body_end     (job_body_end),
      .job_ip_len_offset(job_ip_len_offset),
      .job_udp_offset   (job_udp_offset),
      .block_valid      (block_valid),
      .block_ready      (block_ready),
      .block_data       (block_data),
      .block_bytes      (block_bytes),
      .block_last       (block_last),
      .page_valid       (page_valid),
      .page_ready       (page_ready),
      .page             (page),
      .page_last        (page_last),
      .finish_idle      (finish_idle),
      .handoff          (handoff),
      .run_bank         (run_bank),
      .run_parity       (run_parity),
      .tail_page        (tail_page),
      .udp_total        (udp_total),
      .write_space      (write_space),
      .direct_push      (direct_push),
      .direct_page      (direct_page),
      .direct_cell_sel  (direct_cell_sel),
      .cell_data_next   (cell_data),
      .bank_clear       (bank_clear),
      .fill_valid       (fill_valid),
      .fill_slot        (fill_slot),
      .fill_page        (fill_page),
      .fill_index       (fill_index),
      .fresh_valid      (fresh_valid),
      .fresh_slot       (fresh_slot),
      .fresh_index      (fresh_index),
      .page_fix_valid   (page_fix_valid)
  );

  // Finish banks, one filled while the other finishes
  for (genvar b = 0; b < 2; b++) begin : g_bank
    mcx_esp_finish_bank u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (bank_clear[b]),
        .fill_valid    (fill_valid[b]),
        .fill_slot     (fill_slot),
        .fill_data     (cell_data),
        .fill_page     (fill_page),
        .fill_index    (fill_index),
        .fresh_valid   (fresh_valid[b]),
        .fresh_slot    (fresh_slot),
        .fresh_page    (fill_page),
        .fresh_index   (fresh_index),
        .page_fix_valid(page_fix_valid[b]),
        .page_fix_slot (fresh_slot),
        .page_fix      (page),
        .patch_valid   (bank_patch[b]),
        .patch_data    (patched_cells),
        .pop_valid     (bank_pop[b]),
        .pop_slot      (pop_slot),
        .slot_valid    (bank_valid[b]),
        .slot_data     (bank_data[b]),
        .slot_page     (bank_page[b]),
        .slot_index    (bank_index[b])
    );
  end

  // Finish side: wait for the trailer and tag, patch, write the held cells, report
  mcx_esp_finish u_finish (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .job_valid                (job_valid),
      .job_tag                  (job_tag),
      .job_hold                 (job_hold),
      .job_dir                  (job_dir),
      .job_mode                 (job_mode),
      .job_inner_l3             (job_inner_l3),
      .job_length               (job_length),
      .job_strip                (job_strip),
      .job_body_end             (job_body_end),
      .job_next_header_offset   (job_next_header_offset),
      .job_next_header          (job_next_header),
      .job_ip_len_offset        (job_ip_len_offset),
      .job_ip_csum_offset       (job_ip_csum_offset),
      .job_udp_offset           (job_udp_offset),
      .job_udp_csum_v6          (job_udp_csum_v6),
      .job_csum_seed            (job_csum_seed),
      .job_done                 (job_done),
      .handoff                  (handoff),
      .run_bank                 (run_bank),
      .run_parity               (run_parity),
      .tail_page                (tail_page),
      .udp_total                (udp_total),
      .finish_idle              (finish_idle),
      .trailer_valid            (trailer_valid),
      .trailer_ready            (trailer_ready),
      .trailer_pad_ok           (trailer_pad_ok),
      .trailer_next_header      (trailer_next_header),
      .trailer_pad_length       (trailer_pad_length),
      .tag_valid                (tag_valid),
      .tag_ready                (tag_ready),
      .tag_value                (tag_value),
      .icv_valid                (icv_valid),
      .icv_ready                (icv_ready),
      .icv                      (icv),
      .direct_push              (direct_push),
      .direct_page              (direct_page),
      .direct_cell_sel          (direct_cell_sel),
      .direct_data              (cell_data),
      .write_space              (write_space),
      .bank_valid               (bank_valid),
      .bank_data                (bank_data),
      .bank_page                (bank_page),
      .bank_index               (bank_index),
      .bank_patch               (bank_patch),
      .bank_pop                 (bank_pop),
      .pop_slot                 (pop_slot),
      .finish_cells             (finish_cells),
      .finish_index             (finish_index),
      .patch_gather             (patch_gather),
      .patch_sum                (patch_sum),
      .patch_fold               (patch_fold),
      .finish_hold              (finish_hold),
      .finish_dir               (finish_dir),
      .finish_mode              (finish_mode),
      .finish_inner_l3          (finish_inner_l3),
      .finish_in_length         (finish_in_length),
      .finish_length            (finish_length),
      .finish_body_end          (finish_body_end),
      .finish_strip             (finish_strip),
      .finish_next_header_offset(finish_next_header_offset),
      .finish_next_header       (finish_next_header),
      .finish_ip_len_offset     (finish_ip_len_offset),
      .finish_ip_csum_offset    (finish_ip_csum_offset),
      .finish_udp_offset        (finish_udp_offset),
      .finish_udp_csum_v6       (finish_udp_csum_v6),
      .finish_csum_seed         (finish_csum_seed),
      .finish_trailer_header    (finish_trailer_header),
      .finish_udp_sum           (finish_udp_sum),
      .finish_tag               (finish_tag),
      .wr                       (wr),
      .lane_done                (lane_done)
  );

  // Header fields of the first page
  mcx_esp_patch u_patch (
      .clk                (clk),
      .gather             (patch_gather),
      .sum                (patch_sum),
      .fold               (patch_fold),
      .hold               (finish_hold),
      .dir                (finish_dir),
      .mode               (finish_mode),
      .inner_l3           (finish_inner_l3),
      .length             (finish_in_length),
      .out_length         (finish_length),
      .strip              (finish_strip),
      .next_header_offset (finish_next_header_offset),
      .next_header        (finish_next_header),
      .ip_len_offset      (finish_ip_len_offset),
      .ip_csum_offset     (finish_ip_csum_offset),
      .udp_offset         (finish_udp_offset),
      .udp_csum_v6        (finish_udp_csum_v6),
      .csum_seed          (finish_csum_seed),
      .trailer_next_header(finish_trailer_header),
      .udp_sum            (finish_udp_sum),
      .tag                (finish_tag),
      .held_in            (finish_cells[1:0]),
      .held_out           (header_cells[1:0])
  );

  assign header_cells[BANK_SLOTS-1:2] = finish_cells[BANK_SLOTS-1:2];

  // ICV bytes into whichever cells hold the end of the frame
  for (genvar s = 0; s < BANK_SLOTS; s++) begin : g_icv
    mcx_esp_icv_place u_icv (
        .dir       (finish_dir),
        .body_end  (finish_body_end),
        .cell_index(finish_index[s]),
        .tag       (finish_tag),
        .cell_in   (header_cells[s]),
        .cell_out  (patched_cells[s])
    );
  end

endmodule
