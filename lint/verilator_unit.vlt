`verilator_config

// A unit read alone has no partner on its interface ports, so the other side's signals look
// undriven or unread. The full design is linted without this file and catches both.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
