`verilator_config

// Shared include files define every field for every unit, so each unit uses
// only some of them. Their names all start with SCH_.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'SCH_*"
