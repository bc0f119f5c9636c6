// SPI cuckoo insert and delete engine

module mcx_spi_insert
  import mcx_pkg::*;
  import mcx_spi_pkg::*;
#(
    parameter int unsigned SEARCH_GROUPS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
          mcx_spi_cmd_if.server    cmd,
          mcx_spi_lookup_if.client table_port
);

  // A search node is one bucket that a displaced entry can move to. Nodes come in groups of
  // four, the alternates of the four entries of one full bucket, so a node's way within its group
  // is also the way its entry leaves in the parent bucket. Sixteen groups reach three moves deep,
  // inside the SPI_MAX_MOVES limit, which binds only if the tree is made larger.
  localparam int unsigned NodeW = $clog2(SEARCH_GROUPS * SPI_WAYS);
  localparam int unsigned GroupW = $clog2(SEARCH_GROUPS);
  localparam int unsigned DepthW = $clog2(SPI_MAX_MOVES + 1);

  typedef logic [NodeW-1:0] node_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [GroupW:0] group_count_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef spi_bucket_index_t [SPI_WAYS-1:0] group_buckets_t;

  typedef enum logic [2:0] {
    STATE_IDLE        = 3'd0,
    STATE_PROBE       = 3'd1,
    STATE_PROBE_WAIT  = 3'd2,
    STATE_SEARCH      = 3'd3,
    STATE_APPLY_READ  = 3'd4,
    STATE_APPLY_WAIT  = 3'd5,
    STATE_APPLY_WRITE = 3'd6,
    STATE_RESPOND     = 3'd7
  } state_e;

  state_e                                           state;
  cmd_status_e                                      status;
  logic                                             key_delete;
  spi_key_t                                         key;
  sa_t                                              key_sa;
  spi_bucket_index_t [SPI_TABLES-1:0]               key_bucket;
  spi_key_t                                         cmd_key;
  logic              [SPI_HASH_W-1:0]               cmd_hash_input;
  // Only the low hash bits index a bucket
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [          31:0]               cmd_crc32;
  logic              [          31:0]               cmd_crc32c;
  /* verilator lint_on UNUSEDSIGNAL */

  // Search tree, one entry per group
  logic                                             group_table        [SEARCH_GROUPS];
  logic                                             group_root_parent  [SEARCH_GROUPS];
  node_t                                            group_parent       [SEARCH_GROUPS];
  depth_t                                           group_depth        [SEARCH_GROUPS];
  group_buckets_t                                   group_bucket       [SEARCH_GROUPS];
  group_count_t                                     group_count;
  logic              [       NodeW:0]               issue_node;
  node_t                                            response_node;
  group_t                                           response_group;
  logic                                             response_table;
  logic              [  SPI_WAYS-1:0]               response_free;
  logic                                             search_read;
  logic                                             append_group;

  // Path walk
  logic                                             current_root;
  logic                                             current_root_table;
  node_t                                            current_node;
  group_t                                           current_group;
  spi_way_t                                         current_way;
  spi_way_t                                         current_slot;
  logic                                             dest_table;
  spi_bucket_index_t                                dest_bucket;
  spi_bucket_index_t                                src_bucket;
  spi_bucket_t                                      write_data;

  spi_bucket_t       [SPI_TABLES-1:0]               resp_data;
  logic              [SPI_TABLES-1:0][SPI_WAYS-1:0] key_match;
  logic              [SPI_TABLES-1:0][SPI_WAYS-1:0] way_free;
  group_buckets_t    [SPI_TABLES-1:0]               alt_bucket;
  spi_entry_t                                       new_entry;
  logic                                             insert_table;

  // Command key hashes
  assign cmd_key = '{tenant: cmd.req_tenant, spi: cmd.req_spi};
  assign cmd_hash_input = spi_hash_input(cmd_key);

  mcx_crc32 #(
      .WIDTH(SPI_HASH_W),
      .POLY (CRC32_POLY)
  ) u_cmd_crc32 (
      .data(cmd_hash_input),
      .crc (cmd_crc32)
  );

  mcx_crc32 #(
      .WIDTH(SPI_HASH_W),
      .POLY (CRC32C_POLY)
  ) u_cmd_crc32c (
      .data(cmd_hash_input),
      .crc (cmd_crc32c)
  );

  // Matches, free ways and alternate buckets of the returned buckets
  // Entries read from table 0 move to table 1 and the reverse, so each table's entries need only
  // the other table's hash.
  assign resp_data = table_port.resp_bucket;

  for (genvar table_index = 0; table_index < SPI_TABLES; table_index++) begin : g_table
    for (genvar way = 0; way < SPI_WAYS; way++) begin : g_way
      logic [SPI_HASH_W-1:0] entry_hash_input;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [          31:0] entry_crc;
      /* verilator lint_on UNUSEDSIGNAL */

      assign key_match[table_index][way] = resp_data[table_index][way].valid &&
          resp_data[table_index][way].key == key;
      assign way_free[table_index][way] = !resp_data[table_index][way].valid;
      assign entry_hash_input = spi_hash_input(resp_data[table_index][way].key);

      mcx_crc32 #(
          .WIDTH(SPI_HASH_W),
          .POLY (table_index == 0 ? CRC32C_POLY : CRC32_POLY)
      ) u_entry_crc (
          .data(entry_hash_input),
          .crc (entry_crc)
      );

      assign alt_bucket[table_index][way] = entry_crc[SPI_BUCKET_W-1:0];
    end
  end

  assign new_entry = '{valid: 1'b1, key: key, sa: key_sa};

  // Direct insert goes to the emptier bucket
  assign insert_table = way_count(way_free[1]) > way_count(way_free[0]);

  // Search response
  assign search_read = state == STATE_SEARCH && table_port.resp_valid;
  assign response_group = response_node[NodeW-1:SPI_WAY_W];
  assign response_table = group_table[response_group];
  assign response_free = way_free[response_table];
  assign append_group = search_read && !(|response_free) &&
      group_depth[response_group] < depth_t'(SPI_MAX_MOVES) &&
      group_count < group_count_t'(SEARCH_GROUPS);

  // Current path step
  assign current_group = current_node[NodeW-1:SPI_WAY_W];
  assign current_way = current_node[SPI_WAY_W-1:0];

  always_comb begin
    if (current_root) begin
      dest_table  = current_root_table;
      dest_bucket = key_bucket[current_root_table];
      src_bucket  = key_bucket[!current_root_table];
    end else begin
      dest_table  = group_table[current_group];
      dest_bucket = group_bucket[current_group][current_way];
      if (group_root_parent[current_group]) begin
        src_bucket = key_bucket[!group_table[current_group]];
      end else begin
        src_bucket = group_bucket[group_parent[current_group][NodeW-1:SPI_WAY_W]]
            [group_parent[current_group][SPI_WAY_W-1:0]];
      end
    end
  end

  // Table requests
  always_comb begin
    table_port.req_valid = 1'b0;
    table_port.req_write = 1'b0;
    table_port.req_write_table = dest_table;
    table_port.req_bucket = key_bucket;
    table_port.req_data = write_data;
    case (state)
      STATE_PROBE: begin
        table_port.req_valid = 1'b1;
      end
      STATE_SEARCH: begin
        table_port.req_valid = group_count_t'(issue_node[NodeW:SPI_WAY_W]) < group_count;
        for (int table_index = 0; table_index < SPI_TABLES; table_index++) begin
          table_port.req_bucket[table_index] =
              group_bucket[issue_node[NodeW-1:SPI_WAY_W]][issue_node[SPI_WAY_W-1:0]];
        end
      end
      STATE_APPLY_READ: begin
        table_port.req_valid = 1'b1;
        table_port.req_bucket[dest_table] = dest_bucket;
        table_port.req_bucket[!dest_table] = src_bucket;
      end
      STATE_APPLY_WRITE: begin
        table_port.req_valid = 1'b1;
        table_port.req_write = 1'b1;
        table_port.req_bucket[dest_table] = dest_bucket;
      end
      default: begin
      end
    endcase
  end

  // Command handshake
  // Nothing is taken or offered while reset is asserted
  assign cmd.req_ready   = rst_n && state == STATE_IDLE && table_port.table_ready;
  assign cmd.resp_valid  = rst_n && state == STATE_RESPOND;
  assign cmd.resp_status = status;

  // Engine control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      status <= STATUS_OK;
      group_count <= '0;
      issue_node <= '0;
      current_root <= 1'b1;
      current_root_table <= 1'b0;
      current_node <= '0;
      current_slot <= '0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (cmd.req_valid && cmd.req_ready) begin
            state <= STATE_PROBE;
          end
        end

        STATE_PROBE: begin
          if (table_port.req_grant) begin
            state <= STATE_PROBE_WAIT;
          end
        end

        STATE_PROBE_WAIT: begin
          current_root <= 1'b1;
          if (key_delete) begin
            if (|key_match) begin
              current_root_table <= !(|key_match[0]);
              state <= STATE_APPLY_WRITE;
            end else begin
              status <= STATUS_NO_SA;
              state  <= STATE_RESPOND;
            end
          end else if (|key_match) begin
            status <= STATUS_DUP_SPI;
            state  <= STATE_RESPOND;
          end else if (|way_free) begin
            current_root_table <= insert_table;
            state <= STATE_APPLY_WRITE;
          end else begin
            group_count <= group_count_t'(SPI_TABLES);
            issue_node <= '0;
            state <= STATE_SEARCH;
          end
        end

        // Reads stream one per granted cycle and return in order, so the first free bucket
        // found is the shallowest
        STATE_SEARCH: begin
          if (table_port.req_valid && table_port.req_grant) begin
            issue_node <= issue_node + 1'b1;
          end
          if (search_read) begin
            if (|response_free) begin
              current_root <= 1'b0;
              current_node <= response_node;
              current_slot <= first_way(response_free);
              state <= STATE_APPLY_READ;
            end else if (append_group) begin
              group_count <= group_count + 1'b1;
            end
          end else if (!table_port.req_valid) begin
            status <= STATUS_TABLE_FULL;
            state  <= STATE_RESPOND;
          end
        end

        STATE_APPLY_READ: begin
          if (table_port.req_grant) begin
            state <= STATE_APPLY_WAIT;
          end
        end

        STATE_APPLY_WAIT: begin
          state <= STATE_APPLY_WRITE;
        end

        STATE_APPLY_WRITE: begin
          if (table_port.req_grant) begin
            if (current_root) begin
              status <= STATUS_OK;
              state  <= STATE_RESPOND;
            end else begin
              current_slot <= current_way;
              if (group_root_parent[current_group]) begin
                current_root <= 1'b1;
                current_root_table <= !group_table[current_group];
              end else begin
                current_node <= group_parent[current_group];
              end
              state <= STATE_APPLY_READ;
            end
          end
        end

        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Command key
  always_ff @(posedge clk) begin
    if (cmd.req_valid && cmd.req_ready) begin
      key_delete <= cmd.req_delete;
      key <= cmd_key;
      key_sa <= cmd.req_sa;
      key_bucket[0] <= cmd_crc32[SPI_BUCKET_W-1:0];
      key_bucket[1] <= cmd_crc32c[SPI_BUCKET_W-1:0];
    end
  end

  // Search tree
  // The probe leaves the children of the two root buckets in groups 0 and 1. A full node appends
  // the alternates of its four entries as the next group, so groups stay in breadth-first order.
  always_ff @(posedge clk) begin
    if (state == STATE_PROBE_WAIT) begin
      for (int table_index = 0; table_index < SPI_TABLES; table_index++) begin
        group_table[table_index] <= table_index == 0;
        group_root_parent[table_index] <= 1'b1;
        group_parent[table_index] <= '0;
        group_depth[table_index] <= depth_t'(1);
        group_bucket[table_index] <= alt_bucket[table_index];
      end
    end else if (append_group) begin
      group_table[group_count[GroupW-1:0]] <= !response_table;
      group_root_parent[group_count[GroupW-1:0]] <= 1'b0;
      group_parent[group_count[GroupW-1:0]] <= response_node;
      group_depth[group_count[GroupW-1:0]] <= group_depth[response_group] + 1'b1;
      group_bucket[group_count[GroupW-1:0]] <= alt_bucket[response_table];
    end
  end

  // Search and path data
  always_ff @(posedge clk) begin
    if (state == STATE_SEARCH && table_port.req_valid && table_port.req_grant) begin
      response_node <= issue_node[NodeW-1:0];
    end

    // Write data of the next step
    // A move copies its entry into the free way and leaves the source to be overwritten by the
    // next step, so a lookup always finds the moving entry in one place or both.
    if (state == STATE_PROBE_WAIT) begin
      if (key_delete) begin
        write_data <= key_match[0] != '0 ? resp_data[0] : resp_data[1];
        write_data[first_way(key_match[0]!='0?key_match[0] : key_match[1])].valid <= 1'b0;
      end else begin
        write_data <= resp_data[insert_table];
        write_data[first_way(way_free[insert_table])] <= new_entry;
      end
    end else if (state == STATE_APPLY_WAIT) begin
      write_data <= resp_data[dest_table];
      write_data[current_slot] <= current_root ? new_entry : resp_data[!dest_table][current_way];
    end
  end

endmodule
