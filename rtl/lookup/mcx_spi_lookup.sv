// Inbound SPI lookup stage

module mcx_spi_lookup
  import mcx_pkg::*;
  import mcx_spi_pkg::*;
#(
    // The insert engine wins the tables at least one cycle in ENGINE_SLOT_PERIOD, so a lookup
    // stream at full rate keeps three quarters of the cycles and inserts still finish.
    parameter int unsigned ENGINE_SLOT_PERIOD = 4,
    parameter int unsigned OUT_FIFO_DEPTH = 4
) (
    input logic                 clk,
    input logic                 rst_n,
          mcx_desc_if.sink      in_desc,
          mcx_desc_if.source    out_desc,
          mcx_spi_cmd_if.server cmd
);

  localparam int unsigned SlotW = ENGINE_SLOT_PERIOD > 1 ? $clog2(ENGINE_SLOT_PERIOD) : 1;
  localparam int unsigned FifoCountW = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned DescW = $bits(pkt_desc_t);

  mcx_spi_lookup_if table_port ();

  logic                               clearing;
  logic                               access_en;
  logic                               access_write;
  spi_bucket_index_t [SPI_TABLES-1:0] access_bucket;
  spi_bucket_t       [SPI_TABLES-1:0] read_data;
  logic              [     SlotW-1:0] slot_count;
  logic                               engine_slot;
  logic                               engine_grant;
  logic                               lookup_request;
  logic                               lookup_read;
  logic                               out_room;

  logic                               in_lookup;
  spi_key_t                           in_key;
  logic              [SPI_HASH_W-1:0] in_hash_input;
  // Only the low hash bits index a bucket
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [          31:0] in_crc32;
  logic              [          31:0] in_crc32c;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               s1_valid;
  logic                               s1_lookup;
  pkt_desc_t                          s1_desc;
  spi_bucket_index_t [SPI_TABLES-1:0] s1_bucket;
  logic                               s1_advance;

  logic                               s2_valid;
  logic                               s2_lookup;
  pkt_desc_t                          s2_desc;
  spi_key_t                           s2_key;
  logic                               s2_hit;
  sa_t                                s2_sa;
  pkt_desc_t                          s2_result;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [FifoCountW-1:0] fifo_count;
  logic                               fifo_out_valid;

  // Input hashes
  assign in_lookup = in_desc.desc.pkt.dir == DIR_IN && in_desc.desc.action == ACTION_APPLY;
  assign in_key = '{tenant: in_desc.desc.pkt.tenant, spi: in_desc.desc.spi};
  assign in_hash_input = spi_hash_input(in_key);

  mcx_crc32 #(
      .WIDTH(SPI_HASH_W),
      .POLY (CRC32_POLY)
  ) u_in_crc32 (
      .data(in_hash_input),
      .crc (in_crc32)
  );

  mcx_crc32 #(
      .WIDTH(SPI_HASH_W),
      .POLY (CRC32C_POLY)
  ) u_in_crc32c (
      .data(in_hash_input),
      .crc (in_crc32c)
  );

  // Engine slot counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else if (slot_count == SlotW'(ENGINE_SLOT_PERIOD - 1)) begin
      slot_count <= '0;
    end else begin
      slot_count <= slot_count + 1'b1;
    end
  end

  assign engine_slot = slot_count == SlotW'(ENGINE_SLOT_PERIOD - 1);

  // Table arbitration
  // Room is counted against the FIFO before the read, because a read result cannot wait.
  assign out_room = 32'(fifo_count) + 32'(s2_valid) < OUT_FIFO_DEPTH;
  assign lookup_request = s1_valid && s1_lookup && out_room;
  assign engine_grant = table_port.req_valid && !clearing && (!lookup_request || engine_slot);
  assign lookup_read = lookup_request && !engine_grant;
  assign s1_advance = s1_valid && out_room && (!s1_lookup || !engine_grant);

  assign access_en = engine_grant || lookup_read;
  assign access_write = engine_grant && table_port.req_write;
  assign access_bucket = engine_grant ? table_port.req_bucket : s1_bucket;

  mcx_spi_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .clearing(clearing),
      .access_en(access_en),
      .access_write(access_write),
      .write_table(table_port.req_write_table),
      .bucket(access_bucket),
      .write_data(table_port.req_data),
      .read_data(read_data)
  );

  // Engine port
  assign table_port.table_ready = !clearing;
  assign table_port.req_grant   = engine_grant;
  assign table_port.resp_bucket = read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_port.resp_valid <= 1'b0;
    end else begin
      table_port.resp_valid <= engine_grant && !table_port.req_write;
    end
  end

  mcx_spi_insert u_insert (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .table_port(table_port.client)
  );

  // Issue stage
  // Ports take and offer nothing while reset is asserted, even in its first cycle
  assign in_desc.ready = rst_n && !clearing && (!s1_valid || s1_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      if (in_desc.valid && in_desc.ready) begin
        s1_valid <= 1'b1;
      end else if (s1_advance) begin
        s1_valid <= 1'b0;
      end
      s2_valid <= s1_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (in_desc.valid && in_desc.ready) begin
      s1_desc <= in_desc.desc;
      s1_lookup <= in_lookup;
      s1_bucket[0] <= in_crc32[SPI_BUCKET_W-1:0];
      s1_bucket[1] <= in_crc32c[SPI_BUCKET_W-1:0];
    end
    if (s1_advance) begin
      s2_desc   <= s1_desc;
      s2_lookup <= s1_lookup;
    end
  end

  // Compare all eight ways
  // A key sits in two ways only while a move copies it, and both copies carry the same SA, so an
  // OR of the matching ways is exact.
  assign s2_key = '{tenant: s2_desc.pkt.tenant, spi: s2_desc.spi};

  always_comb begin
    s2_hit = 1'b0;
    s2_sa  = '0;
    for (int table_index = 0; table_index < SPI_TABLES; table_index++) begin
      for (int way = 0; way < SPI_WAYS; way++) begin
        if (read_data[table_index][way].valid && read_data[table_index][way].key == s2_key) begin
          s2_hit = 1'b1;
          s2_sa  = s2_sa | read_data[table_index][way].sa;
        end
      end
    end
  end

  // Result descriptor
  always_comb begin
    s2_result = s2_desc;
    if (s2_lookup) begin
      if (s2_hit) begin
        s2_result.pkt.sa = s2_sa;
        s2_result.pkt.sa_valid = 1'b1;
      end else begin
        s2_result.action = ACTION_DROP;
        s2_result.drop_reason = DROP_UNKNOWN_SPI;
      end
    end
  end

  // Output queue
  mcx_fifo #(
      .WIDTH(DescW),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s2_valid),
      .in_ready(fifo_in_ready),
      .in_data(s2_result),
      .out_valid(fifo_out_valid),
      .out_ready(out_desc.ready),
      .out_data(out_desc.desc),
      .count(fifo_count)
  );

  assign out_desc.valid = rst_n && fifo_out_valid;

endmodule
