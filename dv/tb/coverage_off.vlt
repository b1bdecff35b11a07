// Top-level builds: only rtl/ lines and branches count toward coverage, so checkers, SRAM
// models, testbench and tests get no line points (less generated C++ to compile). The
// test-plan cover points are user coverage, which coverage_off leaves in place.
`verilator_config
coverage_off -file "*/rtl/checkers/*"
coverage_off -file "*/dv/*"
