`verilator_config

// the physical free count is read only by the bound free-cell checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_top.v" -match "*fc_free_cells*"
