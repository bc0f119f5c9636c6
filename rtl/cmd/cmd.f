rtl/cmd/mcx_key_expand.sv
rtl/cmd/mcx_hpow.sv
rtl/cmd/mcx_cmd_fetch.sv
rtl/cmd/mcx_cmd_tenants.sv
rtl/cmd/mcx_cmd_exec.sv
rtl/cmd/mcx_cmd_cpl.sv
rtl/cmd/mcx_cmd_mgr.sv
