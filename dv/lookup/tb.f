-f rtl/base.f
-f rtl/macros.f
-f rtl/lookup/lookup.f
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_fifo_chk.sv
rtl/chk/mcx_common_bind.sv
rtl/chk/mcx_spi_chk.sv
rtl/chk/mcx_spi_insert_chk.sv
rtl/chk/mcx_spi_bind.sv
dv/lookup/tb_spi_lookup.sv
dv/lookup/tb_crc32.sv
