`verilator_config

// Assertions sample the reset through disable iff, which is simulation only, so the mixed use is safe
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package holds every constant of both builds, and a unit or a build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/gj_pkg.sv"

// Size functions take the whole configuration struct and read one field of it
lint_off -rule UNUSEDSIGNAL -file "*/gj_pkg.sv" -match "*function variable*cfg*"

// The synchronized reset feeds asynchronous resets and the assertions' disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*/gj_rst_sync.sv" -match "*stages_q*"
