// ---------------------------------------------------------------------------
// waivers.vlt : lint waivers of the shipped builds
// ---------------------------------------------------------------------------
`verilator_config

// Shared include
// Every module includes the shared localparams and uses only a few of them.
// The lint tool matches a waiver against the including file, never against
// tmg_defs.vh, so the waiver has to cover every RTL file.
lint_off -rule UNUSEDPARAM -file "*/rtl/*"

// Macro models
// The simulation models of the PDK macros are not shipped and are not
// linted. The wrappers that instantiate them are.
lint_off -file "*/dv/macros/*"

// Open outputs
// Outputs that a parent does not use (FIFO levels, spare flags) are left open
// by name, as the coding rules allow.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/*"
// SCL corrected flag
// A corrected store row is used as delivered, and the store's error events
// count it, so the engine never reads the flag.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/scl/tmg_scl.v" -match "*ld_rsp_corrected*"
// Top-level signals of units not in this build
// The BP engine, the UCI encoder, the error unit and the watchdogs are not
// part of this build. Their register fields, DMA client lanes, store loader
// lane and status signals are wired at the top and read by nothing yet.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'bp_*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'wdog_*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'rd_rsp_data'[511:384]*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'rd_rsp_err'[7:6]*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'wr_rsp_err'[3:2]*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'dma_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'ld_rsp_data'[191:96]*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'ecc_event_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'ecc_event_syndrome'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/tmg_top.v" -match "*'scl_busy'*"
