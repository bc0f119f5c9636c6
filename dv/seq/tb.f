-f rtl/base.f
-f rtl/macros.f
-f rtl/seq/seq.f
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_seq_chk.sv
dv/seq/tb_seq_bind.sv
dv/seq/tb_seq.sv
