`verilator_config

// Both builds define ihn_cfg_pkg, each in a file named after its build, so the
// package name cannot match the file name.
lint_off -rule DECLFILENAME -file "*rtl/cfg/ihn_cfg_*.sv" -match "*ihn_cfg_pkg*"

// With a single requester there is no pointer, so the clock, reset and advance
// inputs of ihn_rr_arb are left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ihn_rr_arb.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ihn_rr_arb.sv" -match "*'rst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ihn_rr_arb.sv" -match "*'advance'*"

// The decoder re-encodes the received data and keeps only the Hamming bits, so the
// copy of the data and the parity bit of that code word are left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ihn_secded_dec.sv" -match "*'recoded'*"

// Macro columns are padded past the RAM width, and the read bits of the padding
// are left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ihn_ram_1r1w.sv" -match "*'rd_word'*"

// An output of a library module that a unit does not need is left open on purpose,
// with an empty connection by name.
lint_off -rule PINCONNECTEMPTY

// The shared package defines every width, field and helper of the block; a build
// or a unit uses only part of them, and the hash and index helpers each read
// only some bits of their arguments.
lint_off -rule UNUSEDPARAM -file "*rtl/ihn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ihn_pkg.sv"

// An I/O port takes no cache state, so the bridge leaves the grant state of its
// responses (bits 13:12 of xbar_io_rsp) unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/ihn_iobridge.sv" -match "*'xbar_io_rsp'[13:12]*"

// The burst helpers of the I/O package take whole AXI address words and read only
// the fields their rule needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/ihn_io_pkg.sv"

// The snoop engine judges the beat under check by its tracker, kind and source,
// and leaves its beat index to the trackers' claims.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/ihn_snoop.sv" -match "*'dp_snp_dat_check'*"

// A give-back never reaches a tracker, so the tracker's request word leaves out
// its flag (bit 7 of creq_t).
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/ihn_trk_pkg.sv" -match "*'req'[7]*"
