`verilator_config

// The page field functions take the whole page and read only the set or the tag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_pkg.sv" -match "*function variable*'page'*"

// A patch is applied by line, size and slot. Its size change is read only by the sums of M3.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_pkg.sv" -match "*function variable*'patch'*"

// The decision reads the layout fields of the entry. The block number is added in M4.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_decide.sv" -match "*'entry'*"

// Fills use IDs 0 to 7 of the client, and a response is an error when its upper bit is set
// (SLVERR or DECERR).
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_fill.sv" -match "*'r_id'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_fill.sv" -match "*'r_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_wb.sv" -match "*'b_resp'*"

// The reserved bits of a filled entry are ignored when read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/meta/coo_mcc_md_fill.sv" -match "*'staged_line'*"

// The checker takes whole records and reads the fields that its properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/chk/coo_mcc_meta_chk.sv"
