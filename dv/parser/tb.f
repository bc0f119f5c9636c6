-f rtl/macros.f
-f rtl/base.f
-f rtl/chk.f
-f rtl/parser/parser.f
rtl/chk/mcx_parser_chk.sv
rtl/chk/mcx_classify_chk.sv
dv/parser/tb_parser.sv
dv/parser/tb_classify.sv
