# Synthesis of one module, its submodules read as black boxes

set top $::env(DVR_SYN_MODULE)
set out $::env(DVR_SYN_DIR)
set stubs $::env(DVR_SYN_STUBS)
set abc_script_override [expr { [info exists ::env(DVR_SYN_ABC_SCRIPT)] ? $::env(DVR_SYN_ABC_SCRIPT) : "" }]

source $::env(SCRIPTS_DIR)/synth_preamble.tcl
if { $abc_script_override ne "" } {
  set abc_args [lreplace $abc_args 1 1 $abc_script_override]
}

read_rtlil $stubs
read_rtlil $out/module.il
hierarchy -check -top $top

# Coarse synthesis, as synth -run coarse:fine -booth, with the multipliers
# saved after width reduction and before Booth encoding
yosys proc
check
opt_expr
opt_clean
check
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
select t:\$mul
write_json -selected $out/mul.json
select -clear
booth
alumacc
share
opt
memory -nomap
opt_clean

select t:\$mem_v2
write_json -selected $out/mem.json
select -clear

# Fine synthesis without ABC, as synth -run fine: -noabc
opt -fast -full
memory_map
opt -full
techmap
opt -fast
hierarchy -check
check

chformal -remove
delete t:\$print
yosys rename -wire
opt -purge

if { [env_var_exists_and_non_empty ADDER_MAP_FILE] } {
  extract_fa
  techmap -map $::env(ADDER_MAP_FILE)
  techmap
  opt -fast -purge
}
if { [env_var_exists_and_non_empty LATCH_MAP_FILE] } {
  techmap -map $::env(LATCH_MAP_FILE)
}
if { [env_var_exists_and_non_empty DFF_LIB_FILE] } {
  dfflibmap -liberty $::env(DFF_LIB_FILE) {*}$lib_dont_use_args
} else {
  dfflibmap {*}$lib_args {*}$lib_dont_use_args
}
opt
setundef -zero

log_cmd abc {*}$abc_args

splitnets
opt_clean -purge
hilomap -singleton \
  -hicell {*}$::env(TIEHI_CELL_AND_PORT) \
  -locell {*}$::env(TIELO_CELL_AND_PORT)
if { $::env(SYNTH_INSBUF) } {
  insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)
}

tee -q -o $out/stat.json stat -json {*}$lib_args
check -assert -mapped
write_verilog -nohex -nodec $out/netlist.v
