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
// Engine corrected flag
// A corrected store row is used as delivered, and the store's error events
// count it, so the engine never reads the flag.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/scl/tmg_scl.v" -match "*ld_rsp_corrected*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/bp/tmg_bp.v" -match "*ld_rsp_corrected*"
