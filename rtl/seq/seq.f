rtl/seq/mcx_seq_pkg.sv
rtl/seq/mcx_seq_lease.sv
rtl/seq/mcx_seq_out.sv
rtl/seq/mcx_seq_precheck.sv
rtl/seq/mcx_seq_update.sv
rtl/seq/mcx_seq_window.sv
rtl/seq/mcx_seq_replay.sv
