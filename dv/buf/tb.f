-f rtl/base.f
-f rtl/macros.f
-f rtl/buf/buf.f
-f rtl/chk.f
rtl/chk/mcx_buf_chk.sv
rtl/chk/mcx_buf_admission_chk.sv
rtl/chk/mcx_buf_pages_chk.sv
rtl/chk/mcx_buf_writers_chk.sv
rtl/chk/mcx_buf_ingress_chk.sv
rtl/chk/mcx_xbar_chk.sv
rtl/chk/mcx_buf_bind.sv
dv/buf/tb_buf.sv
