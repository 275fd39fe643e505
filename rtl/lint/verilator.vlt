`verilator_config

// every unit takes only the names it needs from the package
lint_off -rule UNUSEDPARAM -file "*rtl/pnj_pkg.sv"

// assertions sample the asynchronous reset in their disable iff
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_ni'*"

// the macro models are simulation views, reached only through the macro arrays
lint_off -file "*dv/models/*"

// the reset synchronizer's last flop drives the block's asynchronous reset by design
lint_off -rule SYNCASYNCNET -file "*rtl/pnj_rst_sync.sv" -match "*sync_q*"
