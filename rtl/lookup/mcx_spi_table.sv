// SPI bucket tables

module mcx_spi_table
  import mcx_pkg::*;
  import mcx_spi_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               clearing,
    input  logic                               access_en,
    input  logic                               access_write,
    input  logic                               write_table,
    input  spi_bucket_index_t [SPI_TABLES-1:0] bucket,
    input  spi_bucket_t                        write_data,
    output spi_bucket_t       [SPI_TABLES-1:0] read_data
);

  spi_bucket_index_t clear_bucket;

  // Clearing walk after reset
  // Every bucket of both tables is written empty, one bucket per cycle, because nothing may rely
  // on the RAM contents at power-up or after a reset in mid-insert.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_bucket <= '0;
    end else if (clearing) begin
      clear_bucket <= clear_bucket + 1'b1;
      if (clear_bucket == spi_bucket_index_t'(SPI_BUCKETS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  for (genvar table_index = 0; table_index < SPI_TABLES; table_index++) begin : g_table
    logic              ram_en;
    logic              ram_we;
    spi_bucket_index_t ram_addr;
    spi_bucket_t       ram_wdata;

    // Port mux
    assign ram_en = clearing || (access_en && (!access_write || write_table == table_index[0]));
    assign ram_we = clearing || access_write;
    assign ram_addr = clearing ? clear_bucket : bucket[table_index];
    assign ram_wdata = clearing ? '0 : write_data;

    mcx_ram_sp #(
        .DEPTH(SPI_BUCKETS),
        .WIDTH($bits(spi_bucket_t))
    ) u_ram (
        .clk(clk),
        .en(ram_en),
        .we(ram_we),
        .addr(ram_addr),
        .wdata(ram_wdata),
        .rdata(read_data[table_index])
    );
  end

endmodule
