[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top mcx_buf_formal mcx_pkg.sv mcx_ram_macro_pkg.sv mcx_alloc_if.sv mcx_tenant_cfg_if.sv mcx_ffs_from.sv mcx_arb_rr.sv mcx_fifo.sv mcx_admission.sv mcx_free_list.sv mcx_admission_formal_chk.sv mcx_buf_formal.sv
prep -top mcx_buf_formal

[files]
rtl/pkg/mcx_pkg.sv
rtl/common/mcx_ram_macro_pkg.sv
rtl/if/mcx_alloc_if.sv
rtl/if/mcx_tenant_cfg_if.sv
rtl/common/mcx_ffs_from.sv
rtl/common/mcx_arb_rr.sv
rtl/common/mcx_fifo.sv
rtl/buf/mcx_admission.sv
rtl/buf/mcx_free_list.sv
formal/mcx_admission_formal_chk.sv
formal/mcx_buf_formal.sv
