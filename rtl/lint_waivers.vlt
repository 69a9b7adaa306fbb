`verilator_config

// Waivers for make lint, each with its reason. Lines starting with
// "// slang:" hold the options that the Makefile passes to slang.

// The async FIFO uses its reset synchronizer output both as the asynchronous
// reset of its pointers and as a synchronous term of s_ready and m_valid.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/ool_rst_sync.v"

// slang: -Wno-unused-subroutine
// The macro models carry a bit-flip task that only testbenches call.

// A RAM narrower than its macros leaves the padding bits of the macro
// outputs unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ool_ram_*.v" -match "*'row_data'*"
