rtl/parser/mcx_parse_pkg.sv
rtl/parser/mcx_parse_sum.sv
rtl/parser/mcx_parse_delay.sv
rtl/parser/mcx_parse_l3.sv
rtl/parser/mcx_parse_ext.sv
rtl/parser/mcx_parse_l4.sv
rtl/parser/mcx_parse_hdr.sv
rtl/parser/mcx_parser.sv
rtl/parser/mcx_classify.sv
