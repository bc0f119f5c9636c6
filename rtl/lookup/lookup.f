rtl/lookup/mcx_spi_pkg.sv
rtl/lookup/mcx_spi_table.sv
rtl/lookup/mcx_spi_insert.sv
rtl/lookup/mcx_spi_lookup.sv
