// Header patch of a held first page

module mcx_esp_patch
  import mcx_pkg::*;
#(
    localparam int unsigned HeldBytes = PAGE_BYTES,
    localparam int unsigned SumWidth  = 32
) (
    input logic clk,

    // Stage strobes of the finish side
    input logic gather,
    input logic sum,
    input logic fold,

    // Packet fields
    input logic                       hold,
    input dir_e                       dir,
    input mode_e                      mode,
    input l3_e                        inner_l3,
    input pkt_len_t                   length,
    input pkt_len_t                   out_length,
    input logic     [            7:0] strip,
    input logic     [            7:0] next_header_offset,
    input logic     [            7:0] next_header,
    input logic     [            7:0] ip_len_offset,
    input logic     [            7:0] ip_csum_offset,
    input logic     [            7:0] udp_offset,
    input logic                       udp_csum_v6,
    input logic     [           15:0] csum_seed,
    input logic     [            7:0] trailer_next_header,
    input logic     [   SumWidth-1:0] udp_sum,
    input logic     [AES_BLOCK_W-1:0] tag,

    // Held page before and after the patch
    input  logic [HeldBytes*8-1:0] held_in,
    output logic [HeldBytes*8-1:0] held_out
);

  logic [7:0] protocol;
  logic [15:0] old_length;
  logic [15:0] new_length;
  logic [15:0] old_word;
  logic [15:0] old_checksum;
  logic [SumWidth-1:0] ip_total;
  logic [SumWidth-1:0] udp_total;
  logic [15:0] ip_checksum;
  logic [15:0] udp_checksum;
  logic [15:0] udp_value;

  function automatic logic [15:0] fold_sum(input logic [SumWidth-1:0] value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + 17'(value[SumWidth-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // The held page is 256 bytes and every patched field lies inside it
  function automatic logic [15:0] held_word(input logic [HeldBytes*8-1:0] bytes,
                                            input logic [7:0] offset);
    logic [7:0] second;
    second = offset + 8'd1;
    return {bytes[8*offset+:8], bytes[8*second+:8]};
  endfunction

  function automatic logic [HeldBytes*8-1:0] put_word(
      input logic [HeldBytes*8-1:0] bytes, input logic [7:0] offset, input logic [15:0] value);
    logic [HeldBytes*8-1:0] result;
    logic [7:0] second;
    second = offset + 8'd1;
    result = bytes;
    result[8*offset+:8] = value[15:8];
    result[8*second+:8] = value[7:0];
    return result;
  endfunction

  // Gather the old fields, add, fold
  always_ff @(posedge clk) begin
    logic [SumWidth-1:0] tag_sum;
    if (gather) begin
      protocol <= dir == DIR_OUT ? next_header : trailer_next_header;
      old_length <= held_word(held_in, ip_len_offset);
      new_length <= held_word(held_in, ip_len_offset) + 16'(out_length) - 16'(length);
      old_word <= held_word(held_in, next_header_offset - 8'd1);
      old_checksum <= held_word(held_in, ip_csum_offset);
    end
    if (sum) begin
      // Incremental update of the IPv4 header checksum for the length and protocol words
      ip_total <= SumWidth'(16'(~old_checksum)) + SumWidth'(16'(~old_length)) +
          SumWidth'(new_length) + SumWidth'(16'(~old_word)) + SumWidth'({old_word[15:8], protocol});
      tag_sum = '0;
      for (int i = 0; i < ICV_BYTES / 2; i++) begin
        tag_sum += SumWidth'({tag[16*i+:8], tag[16*i+8+:8]});
      end
      udp_total <= udp_sum + SumWidth'(csum_seed) + tag_sum;
    end
    if (fold) begin
      ip_checksum  <= ~fold_sum(ip_total);
      udp_checksum <= ~fold_sum(udp_total);
    end
  end

  // Send a computed zero as all ones
  assign udp_value = udp_checksum == '0 ? '1 : udp_checksum;

  // Write the header fields
  always_comb begin
    held_out = held_in;
    if (mode == MODE_TRANSPORT) begin
      held_out[8*next_header_offset+:8] = protocol;
      held_out = put_word(held_out, ip_len_offset, new_length);
      if (inner_l3 == L3_IPV4) begin
        held_out = put_word(held_out, ip_csum_offset, ip_checksum);
      end
    end else if (dir == DIR_IN) begin
      held_out = put_word(held_out, strip, protocol == 8'd41 ? 16'h86dd : 16'h0800);
    end
    if (udp_csum_v6) begin
      held_out = put_word(held_out, udp_offset + 8'd6, udp_value);
    end
    if (!hold) held_out = held_in;
  end

endmodule
