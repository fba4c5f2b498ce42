# Timing constraints of ib_top (ASAP7, units of picoseconds).
# Core 425 MHz, debug APB 100 MHz, watchdog 50 MHz. The three domains are asynchronous to each
# other and cross only through the common-cell synchronizers, hence the clock groups.
current_design ib_top

# clk_period is the core clock; the flow also reads it (first `set clk_period`) for ABC.
set clk_period 2353
set dbg_period 10000
set wdt_period 20000
# External share of the cycle on every data port: the logic outside ib_top uses 30 %.
set io_pct     0.3

create_clock -name core_clk -period $clk_period [get_ports clk_i]
create_clock -name dbg_clk  -period $dbg_period [get_ports dbg_pclk_i]
create_clock -name wdt_clk  -period $wdt_period [get_ports wdt_clk_i]

set_clock_groups -asynchronous -group {core_clk} -group {dbg_clk} -group {wdt_clk}

# Ports by clock domain: the APB4 debug port and its reset belong to the debug clock, the
# watchdog reset to the watchdog clock, everything else to the core clock.
set clk_ports     [get_ports {clk_i dbg_pclk_i wdt_clk_i}]
set dbg_ports_in  [get_ports {dbg_presetn_i dbg_psel_i dbg_penable_i dbg_paddr_i dbg_pwrite_i
                              dbg_pwdata_i dbg_pstrb_i dbg_pprot_i}]
set dbg_ports_out [get_ports {dbg_pready_o dbg_prdata_o dbg_pslverr_o}]
set wdt_ports_in  [get_ports {wdt_rst_ni}]
set core_in  [delete_from_list [all_inputs] [concat $clk_ports $dbg_ports_in $wdt_ports_in]]
set core_out [delete_from_list [all_outputs] $dbg_ports_out]

set_input_delay  [expr {$clk_period * $io_pct}] -clock core_clk $core_in
set_output_delay [expr {$clk_period * $io_pct}] -clock core_clk $core_out
set_input_delay  [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_ports_in
set_output_delay [expr {$dbg_period * $io_pct}] -clock dbg_clk $dbg_ports_out
set_input_delay  [expr {$wdt_period * $io_pct}] -clock wdt_clk $wdt_ports_in

# Inputs are driven by a small buffer, not by an ideal source.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $dbg_ports_in $wdt_ports_in]
