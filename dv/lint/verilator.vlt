`verilator_config

// the RAM models draw whole 32-bit random words for their unknown output and keep only WIDTH bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/icu_ram_*.v" -match "*'bits'*"
