// SPI table types

package mcx_spi_pkg;

  import mcx_pkg::*;

  localparam int unsigned SPI_TABLES = 2;
  localparam int unsigned SPI_WAY_W = $clog2(SPI_WAYS);

  // Table 0 is indexed by CRC-32, table 1 by CRC-32C
  localparam logic [31:0] CRC32_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC32C_POLY = 32'h82F6_3B78;

  // Hash input is {tenant, SPI} zero-extended to five bytes, SPI bits 7:0 first
  localparam int unsigned SPI_HASH_W = 40;

  typedef logic [SPI_BUCKET_W-1:0] spi_bucket_index_t;
  typedef logic [SPI_WAY_W-1:0] spi_way_t;

  typedef struct packed {
    tenant_t tenant;
    spi_t    spi;
  } spi_key_t;

  typedef struct packed {
    logic     valid;
    spi_key_t key;
    sa_t      sa;
  } spi_entry_t;

  typedef spi_entry_t [SPI_WAYS-1:0] spi_bucket_t;

  function automatic logic [SPI_HASH_W-1:0] spi_hash_input(input spi_key_t key);
    return SPI_HASH_W'(key);
  endfunction

  // Lowest set way of a mask
  function automatic spi_way_t first_way(input logic [SPI_WAYS-1:0] mask);
    spi_way_t way;
    way = '0;
    for (int way_index = SPI_WAYS - 1; way_index >= 0; way_index--) begin
      if (mask[way_index]) begin
        way = spi_way_t'(way_index);
      end
    end
    return way;
  endfunction

  function automatic logic [SPI_WAY_W:0] way_count(input logic [SPI_WAYS-1:0] mask);
    logic [SPI_WAY_W:0] count;
    count = '0;
    for (int way_index = 0; way_index < SPI_WAYS; way_index++) begin
      count = count + (SPI_WAY_W + 1)'(mask[way_index]);
    end
    return count;
  endfunction

endpackage
