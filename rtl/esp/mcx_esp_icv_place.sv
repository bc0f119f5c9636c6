// ICV bytes into one output cell

module mcx_esp_icv_place
  import mcx_pkg::*;
#(
    localparam int unsigned IndexWidth = PAGE_COUNT_W + 1,
    localparam int unsigned StartWidth = PKT_LEN_W + 2
) (
    input  dir_e                       dir,
    input  pkt_len_t                   body_end,
    input  logic     [ IndexWidth-1:0] cell_index,
    input  logic     [AES_BLOCK_W-1:0] tag,
    input  logic     [     CELL_W-1:0] cell_in,
    output logic     [     CELL_W-1:0] cell_out
);

  localparam int unsigned TagIndexWidth = $clog2(ICV_BYTES);
  localparam int unsigned NearWidth = $clog2(CELL_BYTES + ICV_BYTES);

  logic [StartWidth-1:0] start;
  logic [StartWidth-1:0] past_start;
  logic [NearWidth-1:0] near_start;
  logic near;
  logic [ICV_BYTES-1:0][7:0] rotated;

  // Byte j of the cell takes ICV byte j - start when that lies in 0 to 15. Count from
  // start + 16 so every compare is unsigned and small, and rotate the tag once so that byte j
  // takes rotated byte j mod 16.
  assign start = StartWidth'(body_end) - StartWidth'({cell_index, 7'b0});
  assign past_start = start + StartWidth'(ICV_BYTES);
  assign near = past_start < StartWidth'(CELL_BYTES + ICV_BYTES);
  assign near_start = NearWidth'(past_start);

  always_comb begin
    for (int b = 0; b < ICV_BYTES; b++) begin
      logic [TagIndexWidth-1:0] source;
      source = TagIndexWidth'(b) - TagIndexWidth'(near_start);
      rotated[b] = tag[8*source+:8];
    end
  end

  // Overwrite the bytes that the ICV covers
  always_comb begin
    cell_out = cell_in;
    for (int j = 0; j < CELL_BYTES; j++) begin
      if (dir == DIR_OUT && near && near_start > NearWidth'(j) &&
          near_start <= NearWidth'(j + ICV_BYTES)) begin
        cell_out[8*j+:8] = rotated[j%ICV_BYTES];
      end
    end
  end

endmodule
