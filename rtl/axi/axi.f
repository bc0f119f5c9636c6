rtl/axi/mcx_regs.sv
rtl/axi/mcx_axi_master.sv
