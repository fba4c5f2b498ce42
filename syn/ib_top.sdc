# Timing constraints of ib_top (ASAP7, units of picoseconds).
# Core 425 MHz, debug APB 100 MHz, watchdog 50 MHz. The three domains are asynchronous to each
# other and cross only through the common-cell synchronizers; every path between two of them is
# bounded to one destination period (end of the file).
current_design ib_top

# clk_period is the core clock; the flow also reads it (first `set clk_period`) for ABC.
set clk_period 2353
set dbg_period 10000
set wdt_period 20000
# External share of the cycle on every data port: the logic outside ib_top uses 30 %.
set io_pct     0.3
# Hold: an input changes no earlier than the BC clock-to-output of the library's smallest flop
# (DFFHQNx1_ASAP7_75t_R, 32 ps at the fast corner), rounded down; an output may change
# from the edge on (minimum output delay 0). Every output drives io_load (fF): about two
# BUFx2_ASAP7_75t_R inputs (0.6 fF each) and a short wire.
set io_min_in  30
set io_load    1.5

create_clock -name core_clk -period $clk_period [get_ports clk_i]
create_clock -name dbg_clk  -period $dbg_period [get_ports dbg_pclk_i]
create_clock -name wdt_clk  -period $wdt_period [get_ports wdt_clk_i]

# Ports by clock domain: the APB4 debug port and its reset belong to the debug clock, the
# watchdog reset to the watchdog clock, everything else to the core clock.
set clk_ports     [get_ports {clk_i dbg_pclk_i wdt_clk_i}]
set dbg_ports_in  [get_ports {dbg_presetn_i dbg_psel_i dbg_penable_i dbg_paddr_i dbg_pwrite_i
                              dbg_pwdata_i dbg_pstrb_i dbg_pprot_i}]
set dbg_ports_out [get_ports {dbg_pready_o dbg_prdata_o dbg_pslverr_o}]
set wdt_ports_in  [get_ports {wdt_rst_ni}]
set core_in  [delete_from_list [all_inputs] [concat $clk_ports $dbg_ports_in $wdt_ports_in]]
set core_out [delete_from_list [all_outputs] $dbg_ports_out]

set_input_delay  -max [expr {$clk_period * $io_pct}] -clock core_clk $core_in
set_output_delay -max [expr {$clk_period * $io_pct}] -clock core_clk $core_out
set_input_delay  -max [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_ports_in
set_output_delay -max [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_ports_out
set_input_delay  -max [expr {$wdt_period * $io_pct}] -clock wdt_clk $wdt_ports_in
set_input_delay  -min $io_min_in -clock core_clk $core_in
set_output_delay -min 0 -clock core_clk $core_out
set_input_delay  -min $io_min_in -clock dbg_clk $dbg_ports_in
set_output_delay -min 0 -clock dbg_clk $dbg_ports_out
set_input_delay  -min $io_min_in -clock wdt_clk $wdt_ports_in

# Inputs are driven by a small buffer, not by an ideal source; outputs drive a small load.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $dbg_ports_in $wdt_ports_in]
set_load $io_load [all_outputs]

# Clock-domain crossings. The domains meet only in the common cells: the data register of
# ib_cdc_handshake (held stable while its request is up; the debug request 47 bits into the
# core domain, the answer 33 bits back, the watchdog configuration 65 bits into the watchdog
# domain, the expiry 3 bits back) and the first flop of ib_sync (sync_q: request, acknowledge,
# toggle and level synchronizers) or of ib_rst_sync. Such a path has no clock relationship, but
# its delay must stay below one destination period, or the data could still be changing when
# the synchronized request lets the destination capture it, and a synchronizer would lose part
# of its resolution time. OpenSTA has no -datapath_only: the nearest form is set_max_delay
# -ignore_clock_latency (delay from the launching register's clock pin to the capturing
# register, without the clock trees) on every path from one clock to another. Asynchronous
# clock groups are not used: they would make these paths false and override the bound. Hold is
# not checked across domains (no clock relationship): set_false_path -hold.
set clk_per(core_clk) $clk_period
set clk_per(dbg_clk)  $dbg_period
set clk_per(wdt_clk)  $wdt_period
foreach src {core_clk dbg_clk wdt_clk} {
  foreach dst {core_clk dbg_clk wdt_clk} {
    if { $src ne $dst } {
      set_max_delay -ignore_clock_latency -from [get_clocks $src] -to [get_clocks $dst] \
        $clk_per($dst)
      set_false_path -hold -from [get_clocks $src] -to [get_clocks $dst]
    }
  }
}
