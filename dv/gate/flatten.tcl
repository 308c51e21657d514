# Re-expresses a synthesized netlist in gate expressions and flops from the Liberty functions of its cells
yosys -import
set top $::env(GATE_TOP)

# CELLS AND NETLIST
# Every standard cell becomes a module built from the function and ff or latch group of its
# Liberty view. The RAM macro stays a black box, so its behavioural model in dv/gate is used.
foreach lib $::env(GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_liberty -lib $::env(GATE_MACRO_LIB)
read_verilog -defer $::env(GATE_NETLIST)
hierarchy -check -top $top

# FLATTEN THE CELLS
# The cells are flattened into the modules of the netlist, and the units that synthesis kept
# as modules stay modules, because a full flatten passed 7.9 GB on this netlist. The port
# wires left behind are merged and their names dropped, which leaves one net per driver. The
# wires the testbench observes are kept by name.
flatten -noscopeinfo
select -assert-none t:*_ASAP7_75t_*
foreach wire $::env(GATE_OBSERVE) {
  # Synthesis splits a kept vector into one wire per bit
  set bits [list $top/w:$wire $top/w:$wire\\\[*\\\]]
  select -assert-min 1 {*}$bits
  setattr -set keep 1 {*}$bits
}
opt_clean -purge
stat
write_verilog -noattr $::env(GATE_OUT)
