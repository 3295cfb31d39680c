`verilator_config

// assertions sample the reset through disable iff, beside the asynchronous reset of the flops
lint_off -rule SYNCASYNCNET -file "*" -match "Signal flopped as both synchronous and async: '*rst_n*'"

// package constants and size functions serve every unit, and a given build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*sch_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*sch_pkg.sv" -match "*function variable*'cfg'*"

// the specification ignores APB protection, and STATUS shows combined busy rather than queue busy
lint_off -rule UNUSEDSIGNAL -file "*sch_regs.sv" -match "*'pprot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*sch_regs.sv" -match "*'sync_status_i'[0]*"

// the jet trigger package serves every unit, and a given build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*sch_jtp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_pkg.sv" -match "*function variable*'cfg'*"

// the jet trigger specification ignores APB protection and the byte address bits 1:0
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_regs.sv" -match "*'pprot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_regs.sv" -match "*'paddr_i'[1:0]*"

// the readout looks at the record summary and the fragment header through their structs and reads
// only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_readout.sv" -match "*'summary'*"
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_readout.sv" -match "*'read_header'*"
lint_off -rule UNUSEDSIGNAL -file "*sch_jtp_readout.sv" -match "*'out_header'*"
