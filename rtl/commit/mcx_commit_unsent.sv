// Unsent bytes per direction

module mcx_commit_unsent
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drops and packets sent by both egress ports
    input logic     drop_valid,
    input dir_e     drop_dir,
    input pkt_len_t drop_length,
    input logic     net_sent_valid,
    input dir_e     net_sent_dir,
    input pkt_len_t net_sent_length,
    input logic     host_sent_valid,
    input dir_e     host_sent_dir,
    input pkt_len_t host_sent_length,

    output logic [DIRS-1:0]                unsent_valid,
    output logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_bytes
);

  logic [DIRS-1:0] unsent_next_valid;
  logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_next_bytes;

  always_comb begin
    unsent_next_valid = '0;
    unsent_next_bytes = '0;
    if (drop_valid) begin
      unsent_next_valid[drop_dir] = 1'b1;
      unsent_next_bytes[drop_dir] = unsent_next_bytes[drop_dir] + (PKT_LEN_W + 2)'(drop_length);
    end
    if (net_sent_valid) begin
      unsent_next_valid[net_sent_dir] = 1'b1;
      unsent_next_bytes[net_sent_dir] = unsent_next_bytes[net_sent_dir] +
          (PKT_LEN_W + 2)'(net_sent_length);
    end
    if (host_sent_valid) begin
      unsent_next_valid[host_sent_dir] = 1'b1;
      unsent_next_bytes[host_sent_dir] = unsent_next_bytes[host_sent_dir] +
          (PKT_LEN_W + 2)'(host_sent_length);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_valid <= '0;
      unsent_bytes <= '0;
    end else begin
      unsent_valid <= unsent_next_valid;
      unsent_bytes <= unsent_next_bytes;
    end
  end

endmodule
