`verilator_config

// package constants serve every unit, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/lpt_pkg.sv"

// the last stage of the reset synchronizer is the engine's asynchronous reset,
// and lint counts the whole vector, whose earlier stages feed it as data
lint_off -rule SYNCASYNCNET -file "*/lpt_reset_sync.sv"

// the residue constant serves the receive mac only
lint_off -rule UNUSEDPARAM -file "*/lpt_crc_pkg.sv"

// per-contract state is declared for the largest build, so a build with fewer
// contracts or indices leaves the upper bits of these vectors unread
lint_off -rule UNUSEDSIGNAL -file "*/lpt_decision.sv" -match "Bits of signal are not used: *"
