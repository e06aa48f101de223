`verilator_config

// Every module includes the whole configuration set, so most of its constants go unused there.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'PV_*"
