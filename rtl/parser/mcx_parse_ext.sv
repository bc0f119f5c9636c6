// IPv6 extension header step

module mcx_parse_ext
  import mcx_pkg::*;
  import mcx_parse_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  hdr_state_t in_state,
    input  window_t    in_window,
    output logic       out_valid,
    output hdr_state_t out_state,
    output window_t    out_window
);

  logic       [7:0] next_header;
  logic       [7:0] ext_len_units;
  logic       [7:0] route_type;
  logic       [7:0] segments_left;
  logic             route_live;
  logic             route_known;
  pos_t             route_at;
  logic             is_ext;
  logic             moves_insert;
  logic             fits;
  pos_t             ext_len;
  pos_t             next_off;
  hdr_state_t       state;

  // Read the next header and length bytes
  assign {next_header, ext_len_units} = window_word(in_window, in_state.chain_off);
  assign {route_type, segments_left} = window_word(in_window, in_state.chain_off + pos_t'(2));

  assign is_ext = !in_state.chain_done &&
      (in_state.chain_nh == PROTO_HOP_BY_HOP || in_state.chain_nh == PROTO_ROUTING ||
       in_state.chain_nh == PROTO_FRAGMENT || in_state.chain_nh == PROTO_DEST_OPTS);
  assign moves_insert = in_state.chain_nh == PROTO_HOP_BY_HOP || in_state.chain_nh == PROTO_ROUTING;
  assign fits = in_state.chain_off + pos_t'(8) <= pos_t'(WINDOW_BYTES);
  assign ext_len = in_state.chain_nh == PROTO_FRAGMENT ? pos_t'(8) :
      pos_t'({ext_len_units, 3'b000}) + pos_t'(8);
  assign next_off = in_state.chain_off + ext_len;

  // Find the final destination: the last 16 bytes of types 0 and 2, segment list [0] of type 4
  assign route_live = in_state.chain_nh == PROTO_ROUTING && segments_left != '0;
  assign route_known = (route_type == ROUTE_SOURCE || route_type == ROUTE_HOME ||
                        route_type == ROUTE_SEGMENT) && ext_len_units >= 8'd2;
  assign route_at = route_type == ROUTE_SEGMENT ? in_state.chain_off + pos_t'(8) :
      in_state.chain_off + pos_t'({ext_len_units, 3'b000}) - pos_t'(8);

  // Step over one header
  always_comb begin
    state = in_state;
    if (is_ext) begin
      if (!fits) begin
        // The header starts too late to read, so the walk ends past the window
        state.chain_done = 1'b1;
        state.hdr_end = in_state.chain_off + pos_t'(8);
        if (in_state.chain_nh == PROTO_ROUTING) begin
          state.route_read   = 1'b0;
          state.route_unread = 1'b1;
        end
      end else begin
        state.chain_off = next_off;
        state.chain_nh = next_header;
        state.chain_nh_off = in_state.chain_off;
        state.hdr_end = next_off;
        if (in_state.chain_nh == PROTO_FRAGMENT) begin
          state.fragment   = 1'b1;
          state.chain_done = 1'b1;
        end
        if (next_off > pos_t'(WINDOW_BYTES)) begin
          state.chain_done = 1'b1;
        end
        // ESP goes after the last hop-by-hop or routing header, so a destination options
        // header ahead of a routing header stays in clear
        if (moves_insert) begin
          state.insert_off = next_off;
          state.insert_nh_off = in_state.chain_off;
        end

        // The last routing header with segments left decides, and its address is read after the walk
        if (route_live) begin
          state.route_read = route_known && route_at + pos_t'(16) <= pos_t'(WINDOW_BYTES);
          state.route_unread = !state.route_read;
          state.route_off = route_at;
        end
      end
    end else if (!in_state.chain_done) begin
      state.chain_done = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_state  <= state;
    out_window <= in_window;
  end

endmodule
