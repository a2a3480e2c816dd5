# Splits the block's synthesized netlist into one netlist a module.
yosys -import

set netlist $::env(BBK_NETLIST)
set out $::env(BBK_UNITS_DIR)

# CELLS AND NETLIST
foreach lib $::env(BBK_LIBS) {
  read_liberty -lib -ignore_miss_func $lib
}
read_verilog -noblackbox $netlist

set modules {}
set file [open $netlist]
while { [gets $file line] >= 0 } {
  if { [regexp {^module ([A-Za-z_][A-Za-z0-9_$]*)\(} $line -> name] } {
    lappend modules $name
  }
}
close $file
if { [llength $modules] == 0 } {
  error "split: no module in $netlist"
}

# CUT
# Every instance of a module of the netlist leaves its parent, and its pins
# become ports of the parent, so each cell of the block is in exactly one unit
# and the block's port delays time both sides of each cut.
set children {}
foreach module $modules {
  lappend children */t:$module
}
expose -evert -sep __ {*}$children

# PORTS
# The clock pins of the cut instances are dropped rather than made outputs,
# and names with brackets or dots are flattened to plain identifiers.
tee -q -o $out/ports.txt select -list */x:*
set file [open $out/ports.txt]
set ports [split [string trim [read $file]] "\n"]
close $file
file delete $out/ports.txt
foreach path $ports {
  regexp {^([^/]+)/(.*)$} $path -> module name
  if { [regexp {[\[\].]} $name] } {
    yosys cd $module
    yosys rename "\\$name" [string map {\[ _ \] _ . _} $name]
    yosys cd
  }
}
yosys delete -port */*__clk
opt_clean

# ONE NETLIST A MODULE
set list [open $out/units.txt w]
foreach module $modules {
  select $module
  write_verilog -noattr -noexpr -nohex -nodec -selected $out/$module.v
  select -clear
  puts $list $module
}
close $list
