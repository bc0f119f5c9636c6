`verilator_config

// Package constants serve every unit, and one unit's lint sees only the ones it uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mcx_ram_macro_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/commit/mcx_commit_pkg.sv" -match "*'RETIRE_*"

// Interface signals that a full build leaves unread, each with the reason
// The sequencing unit treats a fill from a record and one from a command alike
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_slot_fill_if.sv" -match "*'from_record'*"
// Dispatch takes a tag on ready, which equals free_valid
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_tag_if.sv" -match "*'free_valid'*"
// Lifetime and context reads answer at a fixed latency that dispatch counts itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_life_if.sv" -match "*'resp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_ctx_rd_if.sv" -match "*'resp_valid'*"
// A write error is reported once, by the AXI master through STATUS.MEM_ERROR
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_mem_wr_if.sv" -match "*'done_error'*"
// The ingress writer takes the sideband from the beat stream, so the copy beside the result is unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcx_parse_if.sv" -match "*'user'*"
// The suite cores name their tag port after the signal it carries
lint_off -rule VARHIDDEN -file "*rtl/if/mcx_core_tag_if.sv" -match "*'tag'*"
