rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_fifo_chk.sv
rtl/chk/mcx_common_bind.sv
