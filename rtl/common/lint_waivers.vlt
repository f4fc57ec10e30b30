`verilator_config

// Assertions sample the reset through disable iff, which is simulation only, so the mixed use is safe
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package holds every constant of both builds, and a unit or a build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/gj_pkg.sv"

// Size functions take the whole configuration struct and read one field of it
lint_off -rule UNUSEDSIGNAL -file "*/gj_pkg.sv" -match "*function variable*cfg*"

// The bank of a line is its low bits, so the rest of the line is not read
lint_off -rule UNUSEDSIGNAL -file "*/gj_pkg.sv" -match "*function variable*line*"

// The synchronized reset feeds asynchronous resets and the assertions' disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*/gj_rst_sync.sv" -match "*stages_q*"

// Commit-trace points of the LSU are read by the testbench only
lint_off -rule UNUSEDSIGNAL -file "*/gj_lsu.sv" -match "*'trace_*"

// The LSU's span helpers take whole spans and lines and read only the fields they compare
lint_off -rule UNUSEDSIGNAL -file "*/gj_lsu*.sv" -match "*function variable*"

// Each DMA stream has a fixed direction, so its write bit is not read
lint_off -rule UNUSEDSIGNAL -file "*/gj_lsu.sv" -match "*dma_*_req_i'[12]*"

// The protection check reads the address, size, store and thread fields of a request only
lint_off -rule UNUSEDSIGNAL -file "*/gj_lsu_prot.sv" -match "*mreq_i*"
