`verilator_config

// Shared include files define every field for every unit, so each unit uses
// only some of them. Their names all start with SCH_.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'SCH_*"

// The reset synchronizer's last stage is the block's reset, so its chain is
// both clocked data and an asynchronous reset by design.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_sync.sync*"
