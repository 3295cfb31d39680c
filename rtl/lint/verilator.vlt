`verilator_config

// assertions sample the reset through disable iff, beside the asynchronous reset of the flops
lint_off -rule SYNCASYNCNET -file "*" -match "Signal flopped as both synchronous and async: '*rst_n*'"

// package constants and size functions serve every unit, and a given build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*sch_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*sch_pkg.sv" -match "*function variable*'cfg'*"

// the specification ignores APB protection, and STATUS shows combined busy rather than queue busy
lint_off -rule UNUSEDSIGNAL -file "*sch_regs.sv" -match "*'pprot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*sch_regs.sv" -match "*'sync_status_i'[0]*"
