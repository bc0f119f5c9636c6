-f rtl/base.f
-f rtl/macros.f
-f rtl/chk.f
dv/common/tb_common_pkg.sv
dv/common/tb_stream_harness.sv
dv/common/tb_ram_common.sv
dv/common/tb_mcx_ram_sp.sv
dv/common/tb_mcx_ram_1r1w.sv
dv/common/tb_mcx_fifo.sv
dv/common/tb_mcx_fifo_ram.sv
dv/common/tb_mcx_reg_slice.sv
dv/common/tb_mcx_regfile.sv
dv/common/tb_mcx_arb_rr.sv
dv/common/tb_mcx_arb_prio.sv
dv/common/tb_mcx_ffs_from.sv
