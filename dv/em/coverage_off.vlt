// Exact-match top-level builds: only the RTL's lines and branches get coverage points, not
// the testbench, the SRAM models or the bound checkers (less C++ to compile and run).
`verilator_config
coverage_off -file "*/rtl/checkers/*"
coverage_off -file "*/dv/models/*"
coverage_off -file "*/dv/em/*"
