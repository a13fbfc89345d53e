`verilator_config
// Interface signals that other units drive or read are unused when bry_protect is linted alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
