# libraries and the linked netlist named by the environment
set netlist $::env(STA_NETLIST)
set top $::env(STA_TOP)
set report $::env(STA_REPORT)
foreach liberty $::env(STA_LIBS) {
  read_liberty $liberty
}
read_verilog $netlist
link_design $top
