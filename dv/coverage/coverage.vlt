`verilator_config

// Count the RTL only. Testbenches and the models of the SRAM macros are not
// shipped, so they carry no coverage points. The checkers keep theirs, for
// their cover properties, and the report drops their lines.
coverage_off -file "dv/*"
