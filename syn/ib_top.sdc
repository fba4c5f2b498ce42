# Timing constraints of ib_top (ASAP7, units of picoseconds).
# Core 425 MHz, debug APB 100 MHz, watchdog 50 MHz; the three domains are asynchronous to each
# other and cross only through the common-cell synchronizers, hence the clock groups.
current_design ib_top

set core_period 2353
set dbg_period  10000
set wdt_period  20000
set io_pct      0.3

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name dbg_clk  -period $dbg_period  [get_ports dbg_pclk_i]
create_clock -name wdt_clk  -period $wdt_period  [get_ports wdt_clk_i]

set_clock_groups -asynchronous -group {core_clk} -group {dbg_clk} -group {wdt_clk}

# Port delays: every data port is timed against the clock of its interface.
set dbg_ports_in  [get_ports {dbg_psel_i dbg_penable_i dbg_paddr_i* dbg_pwrite_i dbg_pwdata_i*
                              dbg_pstrb_i* dbg_pprot_i*}]
set dbg_ports_out [get_ports {dbg_pready_o dbg_prdata_o* dbg_pslverr_o}]
set clk_ports     [get_ports {clk_i dbg_pclk_i wdt_clk_i}]
set core_in  [remove_from_collection [all_inputs] [concat $clk_ports $dbg_ports_in]]
set core_out [remove_from_collection [all_outputs] $dbg_ports_out]

set_input_delay  [expr $core_period * $io_pct] -clock core_clk $core_in
set_output_delay [expr $core_period * $io_pct] -clock core_clk $core_out
set_input_delay  [expr $dbg_period * $io_pct]  -clock dbg_clk  $dbg_ports_in
set_output_delay [expr $dbg_period * $io_pct]  -clock dbg_clk  $dbg_ports_out
