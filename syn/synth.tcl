# Yosys synthesis of the full design onto ASAP7 RVT cells at the slow corner;
# SRAM macros stay blackboxes from their liberty views. The hierarchy is kept so
# that ABC maps each unit alone (the flattened design ran over an hour in ABC).
yosys -import

set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)
set lib_args {}
foreach lib $::env(STD_LIBS) { lappend lib_args -liberty $lib }
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} { lappend dont_use_args -dont_use $cell }

set macro_lib_args {}
foreach lib $::env(MACRO_LIBS) {
  read_liberty -lib $lib
  lappend macro_lib_args -liberty $lib
}
set param_args {}
foreach param $::env(SYNTH_PARAMS) { lappend param_args -G $param }
read_slang -D SYNTHESIS --unroll-limit=1000000 --keep-hierarchy --top $top {*}$param_args {*}$::env(RTL_FILES)
hierarchy -check -top $top

# -noshare: SAT-based resource sharing ran for over 40 minutes on the full design.
synth -top $top -noabc -noshare
opt -purge
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
# Mapping and fanout buffering as the stock ORFS flow does it (ASAP7 driver and load).
set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $::env(ABC_SCRIPT) {*}$lib_args {*}$dont_use_args -constr $constr_file -D 2500
splitnets
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

tee -o $out_dir/stat.txt stat -top $top {*}$lib_args {*}$macro_lib_args
write_verilog -noattr -noexpr $out_dir/$top.v
