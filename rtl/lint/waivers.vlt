// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// ---- Shared definitions ----
// Every module includes the shared localparam files whole and reads only the
// few names it needs. Verilator reports these against the including module,
// so the waiver matches the AW_ prefix that only the shared files use.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'AW_*"

// ---- Variant parameter ----
// Every unit takes VARIANT so that the top passes it to all of them alike.
// Units whose logic is the same in -B16 and -I8 leave it unused.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VARIANT'"
