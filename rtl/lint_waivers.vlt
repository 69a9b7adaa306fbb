`verilator_config

// Waivers for make lint, each with its reason. Lines starting with
// "// slang:" hold the options that the Makefile passes to slang.

// The async FIFO uses its reset synchronizer output both as the asynchronous
// reset of its pointers and as a synchronous term of s_ready and m_valid.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/ool_rst_sync.v"

// A RAM narrower than its macros leaves the padding bits of the macro
// outputs unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ool_ram_*.v" -match "*'row_data'*"

// Registers are word-aligned and the block makes no protection distinction,
// so the low address bits and PPROT are not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_host.v" -match "*'s_apb_paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_host.v" -match "*'s_apb_pprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_host_tables.v" -match "*_address'[1:0]*"

// Byte-merge helpers and offset words take whole buses and use some bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_host.v" -match "*'irq_clear_word'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_host_tables.v" -match "*function variable*"

// The DBPSK decision needs only the real part of the sum, the metadata entry
// only its valid mask, and the magnitude field only the bits above the LSB scale.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_tps.v" -match "*'s_tps_sum_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_tps.v" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_tps.v" -match "*'magnitude_full'*"

// The carrier-map packing register shifts its oldest entry out unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_cmap.v" -match "*'word_reg'[2:0]*"

// Acquisition has one angle in flight at a time and leaves the arctangent's
// tag output open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ool_acq_peak.v" -match "*'m_tag'*"

// In the two-branch and one-branch builds the 2-bit branch number indexes
// vectors of two entries or one. Branch numbers never exceed NUM_BRANCHES - 1,
// so the bits above the vector's own index are always zero.
lint_off -rule WIDTHTRUNC -file "*" -match "*requires 1 bit index, not 2 bits*"

// Smaller builds leave the top bits of branch numbers, carrier addresses and
// branch masks unused; the buses keep the full build's widths.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_tracking*.v" -match "*_branch_reg'[1]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_supervisor_meta.v" -match "*'cp_branch'[1]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_tps.v" -match "*'valid_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ool_cmap.v" -match "*_addr'[12:11]*"

// slang runs with its default warnings, all of them errors. Its pedantic
// classes (sign conversion, mixed-type arithmetic) are left off, because the
// Verilog-2005 source mixes signed and unsigned operands on purpose with
// explicit casts where the sign matters.
