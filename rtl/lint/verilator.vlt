`verilator_config

// the physical free count is read only by the bound free-cell checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_top.v" -match "*fc_free_cells*"

// the free budget after a cycle's decisions is read only by the decision-path testbenches
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_top.v" -match "*dec_free*"
