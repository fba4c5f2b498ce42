# Timing constraints of one unit of ib_top laid out alone (make pnr, unit by unit; ASAP7, ps).
# The unit is the flow's top (DESIGN_NAME). Its clocks are the ports of ib_top's clocks that it
# has: clk_i (core, 425 MHz), dbg_pclk_i (debug APB, 100 MHz), wdt_clk_i (watchdog, 50 MHz),
# asynchronous to each other as in ib_top.sdc.
#
# Budget rule for the unit's ports: every data input arrives 30 % of its clock's period after the
# edge, and every data output must be valid 30 % of the period before the next edge. The reason:
# the units are connected register to register, or through a short selection, at their
# boundaries; the sending unit's clock-to-output and wire take at most 30 % of the cycle and the
# receiving unit's setup path gets the remaining 70 %. A path that runs combinationally through
# a unit from an input to an output gets 40 % of the cycle here, which is what the two 30 %
# shares leave; such a path then has 30 % on each side in its neighbours. The rule is checked
# against the unit-boundary paths that make synth-hier reports (doc/implementation.rst).
set clk_period 2353
set dbg_period 10000
set wdt_period 20000
set io_pct     0.3

set clk_defs [list clk_i core_clk $clk_period dbg_pclk_i dbg_clk $dbg_period \
                wdt_clk_i wdt_clk $wdt_period]
set clk_ports {}
set groups {}
foreach {port name period} $clk_defs {
  set p [get_ports -quiet $port]
  if { [llength $p] > 0 } {
    create_clock -name $name -period $period $p
    lappend clk_ports $port
    lappend groups -group [list $name]
  }
}
if { [llength $clk_ports] == 0 } {
  error "ib_unit.sdc: the unit has no clock port (clk_i, dbg_pclk_i, wdt_clk_i)"
}
if { [llength $clk_ports] > 1 } {
  set_clock_groups -asynchronous {*}$groups
}

# Ports of the debug and watchdog domains go by name: the APB signals and the debug reset to
# dbg_clk, the watchdog reset to wdt_clk; every other port belongs to core_clk.
set dbg_in  [get_ports -quiet {dbg_presetn_i dbg_psel_i dbg_penable_i dbg_paddr_i* dbg_pwrite_i
                               dbg_pwdata_i* dbg_pstrb_i* dbg_pprot_i*}]
set dbg_out [get_ports -quiet {dbg_pready_o dbg_prdata_o* dbg_pslverr_o}]
set wdt_in  [get_ports -quiet {wdt_rst_ni}]
set core_in [delete_from_list [all_inputs] \
               [concat [get_ports $clk_ports] $dbg_in $wdt_in]]
set core_out [delete_from_list [all_outputs] $dbg_out]

set_input_delay  [expr {$clk_period * $io_pct}] -clock core_clk $core_in
set_output_delay [expr {$clk_period * $io_pct}] -clock core_clk $core_out
if { [llength $dbg_in] > 0 } {
  set_input_delay  [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_in
}
if { [llength $dbg_out] > 0 } {
  set_output_delay [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_out
}
if { [llength $wdt_in] > 0 } {
  set_input_delay  [expr {$wdt_period * $io_pct}] -clock wdt_clk $wdt_in
}

# Inputs are driven by a small buffer, not by an ideal source.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $dbg_in $wdt_in]
