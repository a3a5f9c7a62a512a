`verilator_config
// Every waiver below carries its reason.

// Shared constants serve every unit, the testbench and later builds, so a
// build that uses only some of them is expected.
lint_off -rule UNUSEDPARAM -file "*rtl/lip_pkg.sv"

// The threshold is read only when LIP_ASAP7 selects the macro tiles.
lint_off -rule UNUSEDPARAM -file "*rtl/common/lip_ram_pkg.sv"

// pprot is ignored by the register port, as the interface specification says.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_apb_if.sv" -match "*pprot*"

// Error responses are attributed by lip_axi, so the sources look only at
// bit 1 of b_resp and the reader ignores r_resp.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_wr_if.sv" -match "*b_resp*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_rd_if.sv" -match "*r_resp*"

// Both lanes of a pass C beat belong to one Doppler bin, so lip_spmul reads
// the window index of lane 0 only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_phasor_if.sv" -match "*win_idx*"

// The signal name abort matches a C function name; it is only a name clash
// in the generated C++, which Verilator resolves.
lint_off -rule SYMRSVDWORD -file "*rtl/if/lip_job_if.sv" -match "*abort*"

// The count bound is trivially true for depths that fill the counter width.
lint_off -rule CMPCONST -file "*rtl/common/lip_fifo_chk.sv"

// Only the S1 mode of lip_dce reads the second raw lane, so the RD build
// leaves it unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_raw_if.sv" -match "*data_odd*"

// The CS build has no lip_rcmc and no pass C, so lip_phgen drives its
// shift interface with constants and nothing reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/lip_shift_if.sv"
