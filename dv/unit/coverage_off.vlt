// Unit builds: only rtl/*.sv lines and branches count toward coverage, so checkers, SRAM
// models and testbench code get no points (less generated C++ to compile).
`verilator_config
coverage_off -file "*/rtl/checkers/*"
coverage_off -file "*/dv/models/*"
coverage_off -file "*/dv/em/*"
coverage_off -file "*tb_*.sv"
coverage_off -file "*tb_*.svh"
coverage_off -file "*_model.svh"
coverage_off -file "*_model_pkg.sv"
