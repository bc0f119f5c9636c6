rtl/buf/mcx_buf_wr_arb.sv
rtl/buf/mcx_xbar.sv
rtl/buf/mcx_free_list.sv
rtl/buf/mcx_buf_links.sv
rtl/buf/mcx_admission.sv
rtl/buf/mcx_ingress_wr.sv
rtl/buf/mcx_pkt_buf.sv
rtl/buf/mcx_buf.sv
