# Timing constraints of one unit of ib_top laid out alone (make pnr, unit by unit; ASAP7, ps).
# The unit is the flow's top (DESIGN_NAME). Its clocks are the ports of ib_top's clocks that it
# has: clk_i (core, 425 MHz), dbg_pclk_i or pclk_i (debug APB, 100 MHz; the APB unit names its
# ports without the dbg_ prefix), wdt_clk_i (watchdog, 50 MHz). A unit without a clock port
# (combinational) is timed against a virtual core_clk.
#
# Port budget: on every boundary between two units the sender's share and the receiver's share
# add up to one cycle of the port's clock. Ordinary ports: the sender's output is valid at 30 %
# of the cycle (output delay 70 % of the period: clock-to-output and the logic behind the last
# register), and the receiver's input arrives at 30 % (input delay 30 %: the receiver has 70 %
# to its registers). A port that runs combinationally through a unit, or an output that is not
# valid at 30 %, has a stated budget in ib_port_budget below: "out p" makes the unit's output
# due at p of the cycle (output delay (1 - p) x period), "in p" makes the input arrive at p; the
# receiving unit's port of the same net has "in p" with the same p, so sender + receiver is
# still one cycle. An output due before 30 % is a register, due no earlier than 15 % (its
# clock-to-output after synthesis, named, is 100 to 160 ps, and layout adds wire and buffers;
# the clock tree is on both sides, see the clock reference below); it gives a unit behind it
# the time for a path through that unit; receivers of the same net without an entry keep their
# arrival at 30 %, later than the output, so their sum stays within the cycle. An output due
# after 30 % has an entry at every receiving unit. The entries come from the synthesized units
# (make synth-unit, the arrival of every output and its paths from inputs; the implementation
# chapter, port budget), each with the unit at the other end; a unit that is not laid out alone
# (glue of ib_core, ib_cpu, ib_core_wb, ib_tcm_sub) is named.
#
# Clock reference of the port delays: a chip with balanced clock trees gives every register the
# same clock insertion delay, so the sending register of an input and the receiving register of
# an output are clocked when this unit's own registers are. Every port delay of a clocked unit is
# therefore taken from the clock at one of its own registers (set_*_delay -reference_pin, the
# clock pin of the first rising-edge flop of the port's clock by name), not from the ideal clock
# at the port: before clock tree synthesis that pin has the ideal clock, from the clock tree on
# its propagated latency at each corner (about 100 to 125 ps at WC and 50 to 75 ps at BC in the
# units laid out). Taken from the ideal edge instead, the minimum input delay would come a whole
# clock tree before this unit's registers, as if the sending register had an ideal clock: the
# flow's hold repair then buffers every register loaded from a port (a hold problem the chip does
# not have), and the setup budgets, measured on the synthesized units with ideal clocks, would
# lose the tree's delay at the sender and gain it at the receiver. Not modelled: the skew between
# the reference register and the register at the other end of the boundary (the skew between
# this unit's own registers is, in their propagated clocks).
#
# Hold: inputs hold their value at least a flop's clock-to-output after that clock (minimum input
# delay io_min_in); outputs may change from it on (minimum output delay 0); every output drives
# io_load. Clock-domain crossings: every path from one clock to another is bounded to one period
# of the destination clock, data path only (see the end of the file).

set clk_period 2353
set dbg_period 10000
set wdt_period 20000
set io_pct     0.3
# BC clock-to-output of the library's smallest flop (DFFHQNx1_ASAP7_75t_R, 32 ps at the
# fast corner), rounded down: the earliest a sending register can change a port.
set io_min_in  30
# Output load in fF: about two BUFx2_ASAP7_75t_R inputs (0.6 fF each) and a short wire.
set io_load    1.5

# Stated budgets: unit, port (bus name), direction, fraction of the cycle at which the port is
# valid, and why (the sending or receiving unit of the net).
# The I-cache's entries (ib_icache's units; its glue is not laid out alone): an output is due
# at its measured arrival (make synth-unit, WC, its inputs at their entries) plus about 70 ps,
# to the percent above; the glue between two units is counted at 25 ps a gate.
set ib_port_budget {
  ib_dev_bridge  local_valid_o   out 0.20 {register (185 ps): the start of the local register bus}
  ib_dev_bridge  local_req_o     out 0.20 {register (126 ps), with local_valid_o}
  ib_dev_bridge  local_rsp_i     in  0.80 {answer of the local register bus (ib_local_regs rsp_o)}
  ib_dev_bridge  timeout_o       out 0.55 {compare of the timeout count with timeout_i, to ib_fault}
  ib_fault       err_valid_i     in  0.55 {holds the peripheral timeout (ib_dev_bridge timeout_o)}
  ib_local_regs  req_valid_i     in  0.20 {from ib_dev_bridge local_valid_o}
  ib_local_regs  req_i           in  0.20 {from ib_dev_bridge local_req_o}
  ib_local_regs  page_present_i  in  0.10 {static: constant, the lockstep page a strap}
  ib_local_regs  page_req_o      out 0.36 {request to the pages, combinational from req_i}
  ib_local_regs  page_valid_o    out 0.36 {page select decoded from req_i}
  ib_local_regs  page_rsp_i      in  0.66 {answers of the pages (reg_rsp_o of each page)}
  ib_local_regs  rsp_o           out 0.80 {page answer selected by req_i, to ib_dev_bridge}
  ib_irq_ctrl    reg_valid_i     in  0.36 {from ib_local_regs page_valid_o}
  ib_irq_ctrl    reg_req_i       in  0.36 {from ib_local_regs page_req_o}
  ib_irq_ctrl    reg_rsp_o       out 0.66 {answer in the access cycle, to ib_local_regs}
  ib_mtimer      reg_valid_i     in  0.36 {from ib_local_regs page_valid_o}
  ib_mtimer      reg_req_i       in  0.36 {from ib_local_regs page_req_o}
  ib_mtimer      reg_rsp_o       out 0.66 {answer in the access cycle, to ib_local_regs}
  ib_tcm_regs    reg_valid_i     in  0.36 {from ib_local_regs page_valid_o}
  ib_tcm_regs    reg_req_i       in  0.36 {from ib_local_regs page_req_o}
  ib_tcm_regs    reg_rsp_o       out 0.66 {answer in the access cycle, to ib_local_regs}
  ib_fault       reg_valid_i     in  0.36 {from ib_local_regs page_valid_o}
  ib_fault       reg_req_i       in  0.36 {from ib_local_regs page_req_o}
  ib_fault       reg_rsp_o       out 0.66 {answer in the access cycle, to ib_local_regs}
  ib_fault       wdt_kick_o      out 0.75 {kick register write decoded from reg_req_i}
  ib_fault       wdt_cfg_write_o out 0.75 {configuration write decoded from reg_req_i}
  ib_fault_wdt   kick_i          in  0.75 {from ib_fault wdt_kick_o}
  ib_fault_wdt   cfg_write_i     in  0.75 {from ib_fault wdt_cfg_write_o}
  ib_trace       loc_valid_i     in  0.36 {from ib_local_regs page_valid_o}
  ib_trace       loc_req_i       in  0.36 {from ib_local_regs page_req_o}
  ib_trace       loc_rsp_o       out 0.66 {answer in the access cycle, to ib_local_regs}
  ib_trace       dbg_valid_i     in  0.75 {from ib_dbg_regs trc_valid_o}
  ib_trace       dbg_req_i       in  0.36 {from ib_dbg_regs trc_req_o}
  ib_trace       dbg_rsp_o       out 0.60 {offset decode (err) and read data, to ib_dbg_regs}
  ib_dbg_regs    trc_req_o       out 0.36 {trace register request, combinational from req_i}
  ib_dbg_regs    trc_rsp_i       in  0.60 {answer of ib_trace dbg_rsp_o}
  ib_dbg_regs    trc_valid_o     out 0.75 {gated by the trace unit's err of this access}
  ib_dbg_regs    rsp_o           out 0.80 {answer in the access cycle, to ib_dbg_apb rsp_i}
  ib_dbg_regs    rsp_valid_o     out 0.80 {with rsp_o, from req_valid_i}
  ib_dbg_regs    req_ready_o     out 0.45 {from rsp_ready_i, to ib_dbg_apb req_ready_i}
  ib_dbg_regs    ctrl_o          out 0.75 {DPC write of this access (ctrl_o.dpc_we), to the core}
  ib_dbg_apb     rsp_i           in  0.80 {from ib_dbg_regs rsp_o}
  ib_dbg_apb     rsp_valid_i     in  0.80 {from ib_dbg_regs rsp_valid_o}
  ib_dbg_apb     req_ready_i     in  0.45 {from ib_dbg_regs req_ready_o}
  ib_axi_slave   itcm_valid_o    out 0.55 {request held off by a core drain to its granule}
  ib_axi_slave   itcm_req_o      out 0.55 {with itcm_valid_o}
  ib_axi_slave   dtcm_valid_o    out 0.55 {request held off by a core drain to its granule}
  ib_axi_slave   dtcm_req_o      out 0.55 {with dtcm_valid_o}
  ib_tcm_ctrl    axi_valid_i     in  0.55 {from ib_axi_slave itcm/dtcm_valid_o}
  ib_tcm_ctrl    axi_req_i       in  0.55 {from ib_axi_slave itcm/dtcm_req_o}
  ib_lsu         dtcm_valid_o    out 0.74 {EX TCM request: the forwarded base register's window
                                           hit in the last gate (ex_rs1_i, 291 ps after it)}
  ib_lsu         dtcm_req_o      out 0.81 {with dtcm_valid_o: address add (486 ps after ex_rs1_i)}
  ib_lsu         itcm_valid_o    out 0.74 {the same to the ITCM's data port (277 ps after ex_rs1_i)}
  ib_lsu         itcm_req_o      out 0.81 {with itcm_valid_o (455 ps after ex_rs1_i)}
  ib_lsu         dc_valid_o      out 0.79 {EX D-cache read with the EX advance in the last gate
                                           (ex_adv_i at 73 %, 55 ps after it), or the ME read}
  ib_lsu         dc_spec_o       out 0.75 {the same without the EX advance: the base register's
                                           window hit (291 ps after ex_rs1_i), me_stall_o}
  ib_lsu         dc_row_addr_o   out 0.74 {set and row: narrow add of the low bits (382 ps after
                                           ex_rs1_i), ME address select}
  ib_lsu         dc_req_o        out 0.81 {with dc_valid_o (455 ps after ex_rs1_i)}
  ib_dcache      rd_valid_i      in  0.79 {from ib_lsu dc_valid_o: L1 registers and grant only}
  ib_dcache      rd_spec_i       in  0.75 {from ib_lsu dc_spec_o: array reads}
  ib_dcache      rd_row_addr_i   in  0.74 {from ib_lsu dc_row_addr_o: RAM address}
  ib_dcache      rd_req_i        in  0.81 {from ib_lsu dc_req_o: L1 address register}
  ib_lsu         dc_deny_o       out 0.36 {PMP denial of the ME read (118 ps after me_trig_i)}
  ib_lsu         dc_live_o       out 0.36 {ME read's uop live (110 ps after me_valid_i)}
  ib_lsu         dc_oldest_o     out 0.38 {ME read's uop oldest (150 ps after me_valid_i)}
  ib_dcache      rd_deny_i       in  0.36 {from ib_lsu dc_deny_o}
  ib_dcache      rd_live_i       in  0.36 {from ib_lsu dc_live_o}
  ib_dcache      rd_oldest_i     in  0.38 {from ib_lsu dc_oldest_o}
  ib_lsu         dcs_valid_o     out 0.48 {D-cache sequence request, held by a DMA write to its
                                           granule (dma_wr_i, the compare in the last gate)}
  ib_lsu         dcs_req_o       out 0.34 {with dcs_valid_o (84 ps after data_priv_i)}
  ib_dcache      dcs_valid_i     in  0.48 {from ib_lsu dcs_valid_o}
  ib_dcache      dcs_req_i       in  0.34 {from ib_lsu dcs_req_o}
  ib_dcache      pma_i           in  0.15 {memory attribute registers of ib_mem_attr (cfg_q, base_q,
                                           mask_q; ib_local_sub's glue)}
  ib_dcache      ms_line_i       in  0.20 {MSHR line register (ib_dcache_mshr line_q, ib_dcache_l1's
                                           glue)}
  ib_dcache      ms_way_i        in  0.20 {MSHR way register (way_q, ib_dcache_mshr)}
  ib_dcache      ms_has_store_i  in  0.20 {MSHR register has_store_q (ib_dcache_mshr)}
  ib_dcache      ms_fb_line_i    in  0.20 {MSHR register fbl_q (ib_dcache_mshr)}
  ib_dcache      ms_active_i     in  0.22 {MSHR state register compared with idle (ib_dcache_mshr)}
  ib_dcache      ms_upg_i        in  0.22 {MSHR op_q and fbl_q, two gates (ib_dcache_mshr)}
  ib_dcache      ms_merge_ok_i   in  0.22 {the inverse of ms_upg_i (ib_dcache_mshr)}
  ib_dcache      wb_line_i       in  0.20 {write-back line registers (ib_dcache_wbb line_q, through
                                           ib_dcache_wbuf; ib_dcache_l1's glue)}
  ib_dcache      wb_index_i      in  0.20 {write-back set registers (ib_dcache_wbb index_q)}
  ib_dcache      wb_way_i        in  0.20 {write-back way registers (ib_dcache_wbb way_q)}
  ib_dcache      wb_busy_i       in  0.22 {write-back state registers compared with idle
                                           (ib_dcache_wbb)}
  ib_dcache      dcs_gnt_o       out 0.91 {sequence grant behind the read request's priority
                                           (259 ps after rd_spec_i), to ib_lsu dcs_gnt_i}
  ib_dcache      st_gnt_o        out 0.90 {drained store's grant behind the read request (249 ps
                                           after rd_spec_i), to ib_lsu drain_gnt_i (at 96 %,
                                           through ib_cpu's glue)}
  ib_dcache      rd_gnt_o        out 0.52 {read grant: the read's line against the write-back lines
                                           (451 ps after wb_line_i; 245 ps after rd_oldest_i), to
                                           ib_lsu dc_gnt_i}
  ib_dcache      rd_rsp_valid_o  out 0.45 {ME answer: flat OR of the tag terms, the cacheability of
                                           the ME address and the LSU's flags (985 ps; 138 ps after
                                           rd_deny_i), to ib_lsu dc_rsp_valid_i}
  ib_dcache      rd_rsp_o        out 0.52 {with rd_rsp_valid_o (1,083 ps after the data RAMs' clock:
                                           SECDED correction), to ib_lsu dc_rsp_i}
  ib_dcache      evict_valid_o   out 0.64 {ME miss's victim (1,238 ps after the RAMs' clock, 934 ps
                                           after ms_line_i), to ib_lsu dc_evict_valid_i}
  ib_dcache      evict_addr_o    out 0.64 {with evict_valid_o, to ib_lsu dc_evict_addr_i}
  ib_dcache      evict_set_o     out 0.52 {tag parity error of the ME read (593 ps after pma_i), to
                                           ib_lsu dc_evict_set_i}
  ib_dcache      perf_miss_o     out 0.58 {event: ME miss (787 ps after ms_line_i), to ib_csr perf_i
                                           (at 70 %)}
  ib_dcache      err_o           out 0.55 {error events of the ME read (996 ps after the RAMs'
                                           clock, 492 ps after cache_ctl_i), to ib_fault err_i}
  ib_dcache      err_valid_o     out 0.55 {with err_o (1,095 ps after the RAMs' clock), to ib_fault
                                           err_valid_i}
  ib_dcache      wb_load_line_o  out 0.68 {ME miss's victim line, against the MSHRs' lines
                                           (1,029 ps after ms_line_i), to ib_dcache_wbuf
                                           (ib_dcache_l1's glue)}
  ib_dcache      wb_load_o       out 0.66 {with wb_load_line_o (974 ps after ms_line_i)}
  ib_dcache      wb_load_ev_o    out 0.66 {with wb_load_line_o (983 ps after ms_line_i)}
  ib_dcache      wb_load_way_o   out 0.66 {with wb_load_line_o (974 ps after ms_line_i)}
  ib_dcache      ms_alloc_o      out 0.61 {ME miss's MSHR allocation (858 ps after ms_line_i), to
                                           ib_dcache_mshr (ib_dcache_l1's glue)}
  ib_dcache      ms_store_o      out 0.58 {store merge into an MSHR (796 ps after ms_line_i)}
  ib_dcache      ms_alloc_op_o   out 0.58 {with ms_alloc_o (793 ps after ms_line_i)}
  ib_dcache      ms_alloc_way_o  out 0.53 {with ms_alloc_o (630 ps after pma_i)}
  ib_dcache      ms_snp_take_o   out 0.39 {snoop line against the MSHRs' lines (350 ps after
                                           ms_line_i), to ib_dcache_mshr}
  ib_dcache      ms_st_wait_o    out 0.37 {drained store against the MSHRs' lines (299 ps after
                                           ms_line_i), to ib_dcache_mshr}
  ib_dcache      fill_done_o     out 0.41 {fill end (145 ps after ms_fill_req_i), to ib_dcache_mshr}
  ib_dcache      uc_wr_o         out 0.51 {uncached write of the ME access (566 ps after pma_i), to
                                           ib_dcache_ncpath (ib_dcache_l1's glue)}
  ib_dcache      uc_rd_o         out 0.48 {uncached read of the ME access (519 ps after pma_i)}
  ib_dcache      snp_res_o       out 0.47 {snoop result against the write-back lines (520 ps after
                                           wb_line_i), to ib_dcache_snoop (ib_dcache_l1's glue)}
  ib_dcache      snp_gnt_o       out 0.46 {snoop grant (272 ps after wb_copy_i), to ib_dcache_snoop}
  ib_dcache      snp_buf_o       out 0.42 {with snp_res_o (418 ps after wb_line_i)}
  ib_dcache      wb_load_snp_o   out 0.38 {with wb_load_o (83 ps after sl_free_i), to
                                           ib_dcache_wbuf}
  ib_lsu         dc_gnt_i        in  0.52 {from ib_dcache rd_gnt_o}
  ib_lsu         dc_rsp_valid_i  in  0.45 {from ib_dcache rd_rsp_valid_o}
  ib_lsu         dc_rsp_i        in  0.52 {from ib_dcache rd_rsp_o}
  ib_lsu         dcs_gnt_i       in  0.91 {from ib_dcache dcs_gnt_o}
  ib_lsu         dc_evict_valid_i in 0.64 {from ib_dcache evict_valid_o}
  ib_lsu         dc_evict_addr_i in  0.64 {from ib_dcache evict_addr_o}
  ib_lsu         dc_evict_set_i  in  0.52 {from ib_dcache evict_set_o}
  ib_fault       err_i           in  0.55 {error events; the D-cache's from ib_dcache err_o, through
                                           ib_local_sub's glue}
  ib_lsu         dev_valid_o     out 0.43 {device request of the ME uop masked by flush_i (291 ps
                                           after it)}
  ib_lsu         dev_req_o       out 0.34 {with dev_valid_o (84 ps after data_priv_i)}
  ib_dev_bridge  dev_valid_i     in  0.43 {from ib_lsu dev_valid_o}
  ib_dev_bridge  dev_req_i       in  0.34 {from ib_lsu dev_req_o}
  ib_lsu         perf_dev_wait_o out 0.38 {event: device wait (180 ps after flush_i), to perf_i}
  ib_lsu         perf_sb_full_o  out 0.35 {event: store buffer full (96 ps after me_valid_i)}
  ib_tcm_ctrl    core_a_valid_i  in  0.74 {DTCM: from ib_lsu dtcm_valid_o (ITCM: ib_fetch, earlier)}
  ib_tcm_ctrl    core_a_req_i    in  0.81 {DTCM: from ib_lsu dtcm_req_o}
  ib_tcm_ctrl    core_b_valid_i  in  0.74 {ITCM: from ib_lsu itcm_valid_o (DTCM: unused)}
  ib_tcm_ctrl    core_b_req_i    in  0.81 {ITCM: from ib_lsu itcm_req_o}
  ib_tcm_ctrl    core_a_gnt_o    out 0.94 {bank arbitration, the core requests entering last: 289 ps
                                           after the core requests}
  ib_tcm_ctrl    core_b_gnt_o    out 0.89 {163 ps after the core requests}
  ib_tcm_ctrl    core_a_dbl_gnt_o out 0.96 {253 ps after the core requests (ITCM fetch double read)}
  ib_tcm_ctrl    drain_gnt_o     out 0.94 {225 ps after the core requests}
  ib_tcm_ctrl    axi_gnt_o       out 0.93 {247 ps after the core requests}
  ib_tcm_ctrl    scrub_gnt_o     out 0.94 {227 ps after the core requests, to ib_tcm_scrub
                                           (ib_tcm_sub's glue)}
  ib_tcm_ctrl    core_a_rsp_o    out 0.42 {read answer: RAM clock-to-output and SECDED correction
                                           (946 ps after the clock)}
  ib_tcm_ctrl    core_b_rsp_o    out 0.42 {the same}
  ib_tcm_ctrl    core_a_rsp_hi_o out 0.42 {the same (ITCM fetch double read)}
  ib_tcm_ctrl    axi_rsp_o       out 0.42 {the same}
  ib_tcm_ctrl    scrub_rsp_o     out 0.42 {the same, to ib_tcm_scrub}
  ib_tcm_ctrl    axi_wr_err_o    out 0.43 {decode of the merged half (973 ps after the clock)}
  ib_lsu         dtcm_gnt_i      in  0.94 {from the DTCM's core_a_gnt_o, into one flop}
  ib_lsu         itcm_gnt_i      in  0.89 {from the ITCM's core_b_gnt_o}
  ib_lsu         drain_gnt_i     in  0.94 {drain_gnt_o of either TCM, selected in ib_cpu's glue}
  ib_lsu         dtcm_rsp_i      in  0.42 {from the DTCM's core_a_rsp_o}
  ib_lsu         itcm_rsp_i      in  0.42 {from the ITCM's core_b_rsp_o}
  ib_axi_slave   itcm_gnt_i      in  0.93 {from ib_tcm_ctrl axi_gnt_o}
  ib_axi_slave   dtcm_gnt_i      in  0.93 {from ib_tcm_ctrl axi_gnt_o}
  ib_axi_slave   itcm_rsp_i      in  0.42 {from ib_tcm_ctrl axi_rsp_o}
  ib_axi_slave   dtcm_rsp_i      in  0.42 {from ib_tcm_ctrl axi_rsp_o}
  ib_axi_slave   itcm_wr_err_i   in  0.43 {from ib_tcm_ctrl axi_wr_err_o}
  ib_axi_slave   dtcm_wr_err_i   in  0.43 {from ib_tcm_ctrl axi_wr_err_o}
  ib_fetch       imem_gnt_i      in  0.94 {the ITCM's core_a_gnt_o, selected in ib_cpu's glue}
  ib_fetch       imem_dbl_gnt_i  in  0.96 {the ITCM's core_a_dbl_gnt_o, through ib_cpu's glue}
  ib_fetch       imem_rsp_i      in  0.76 {the ITCM's core_a_rsp_o (42 %) or the I-cache's response,
                                           selected in ib_cpu's glue by the I-cache's response
                                           valid (I-cache block below)}
  ib_fetch       imem_rsp_hi_i   in  0.76 {the ITCM's core_a_rsp_hi_o (42 %) or the I-cache's
                                           upper block, selected by the I-cache's response valid}
  ib_fetch       imem_rsp_valid_i in 0.76 {I-cache response valid: the hit decision of
                                           ib_icache's glue behind ib_icache_lookup hit_o and
                                           data_perr_o (69 %), ORed with the ITCM's valid in
                                           ib_cpu's glue}
  ib_fetch       imem_hi_valid_i in  0.77 {I-cache upper block valid, selected by its response
                                           valid}
  ib_icache_arrays   tag_rdata_o   out 0.15 {read register (103 ps), to ib_icache_lookup}
  ib_icache_arrays   tag2_rdata_o  out 0.15 {read register (104 ps), to the second ib_icache_lookup}
  ib_icache_arrays   data_rdata_o  out 0.15 {RAM macro clock-to-output (218 ps), to
                                           ib_icache_lookup}
  ib_icache_arrays   index_i       in  0.52 {RAM port index of ib_icache's glue: its priority mux
                                           behind ib_icache_lfb alloc_rd_line_o (47 %)}
  ib_icache_arrays   rd_i          in  0.40 {RAM port priority of ib_icache's glue behind the fill
                                           buffers' match (ib_icache_lfb l_match_o, 32 %)}
  ib_icache_arrays   data_rd_i     in  0.40 {the same priority}
  ib_icache_arrays   nxt_i         in  0.40 {the same priority}
  ib_icache_arrays   tag_we_i      in  0.74 {allocation write: victim choice of ib_icache's glue
                                           behind ib_icache_lookup hit_way_o (68 %), hit_o,
                                           ib_icache_plru victim_o (64 %)}
  ib_icache_arrays   data_we_i     in  0.74 {the same victim}
  ib_icache_arrays   wr_tag_i      in  0.49 {ib_icache_lfb alloc_rd_line_o (47 %), one gate of glue}
  ib_icache_arrays   wr_valid_i    in  0.34 {allocation write grant of ib_icache's glue behind
                                           fetch's flush (imem_flush_o, 30 %)}
  ib_icache_arrays   wr_line_i     in  0.51 {from ib_icache_lfb alloc_rd_data_o}
  ib_icache_arrays   tag_flip_i    in  0.52 {injection gated by the allocation's check
                                           (ib_icache_lfb alloc_rd_ok_o, 49 %) in ib_icache's glue}
  ib_icache_lookup   tag_rdata_i   in  0.15 {from ib_icache_arrays tag_rdata_o, tag2_rdata_o}
  ib_icache_lookup   data_rdata_i  in  0.15 {from ib_icache_arrays data_rdata_o}
  ib_icache_lookup   blk_i         in  0.15 {registers l_addr_q, l_nxt_q of ib_icache's glue}
  ib_icache_lookup   cmp_tag_i     in  0.49 {tag of the RAM outputs' owner, selected in ib_icache's
                                           glue: ib_icache_lfb alloc_rd_line_o (47 %) or registers}
  ib_icache_lookup   blk_data_o    out 0.70 {way select (412 ps after cmp_tag_i), to ib_icache's
                                           glue: the response to ib_fetch}
  ib_icache_lookup   data_perr_o   out 0.69 {block parity of the hit way (390 ps after cmp_tag_i)}
  ib_icache_lookup   match_o       out 0.69 {tag compare (389 ps after cmp_tag_i), to
                                           ib_icache_maint linv_match_i}
  ib_icache_lookup   hit_o         out 0.67 {349 ps after cmp_tag_i, to ib_icache_prefetch hit_i}
  ib_icache_lookup   hit_way_o     out 0.68 {355 ps after cmp_tag_i, to the victim choice}
  ib_icache_lookup   tag_perr_o    out 0.31 {tag parity (289 ps after tag_rdata_i), to the glue}
  ib_icache_lookup   valid_o       out 0.31 {tag parity and valid bit (281 ps after tag_rdata_i)}
  ib_icache_plru     vic_index_i   in  0.47 {from ib_icache_lfb alloc_rd_line_o}
  ib_icache_plru     victim_o      out 0.64 {pseudo-LRU bits of the set (317 ps after vic_index_i)}
  ib_icache_plru     upd_valid_i   in  0.73 {hit of the lookup stage (ib_icache_lookup hit_o and
                                           data_perr_o through ib_icache's glue) or allocation}
  ib_icache_plru     upd_way_i     in  0.73 {hit way or victim (ib_icache_lookup hit_way_o through
                                           the victim choice of ib_icache's glue)}
  ib_icache_plru     upd_index_i   in  0.52 {set of the allocation (ib_icache_lfb alloc_rd_line_o)
                                           or of the lookup stage, selected by the allocation's
                                           check (ib_icache_lfb alloc_rd_ok_o)}
  ib_icache_maint    linv_match_i  in  0.69 {from ib_icache_lookup match_o}
  ib_icache_maint    linv_probe_gnt_i in 0.38 {probe grant of ib_icache's RAM port priority (glue)}
  ib_icache_prefetch hit_i         in  0.67 {from ib_icache_lookup hit_o}
  ib_icache_prefetch l_create_i    in  0.71 {demand miss of the lookup stage: ib_icache's glue
                                           behind ib_icache_lookup hit_o}
  ib_icache_prefetch trig_i        in  0.71 {the same miss, or a fill buffer's match}
  ib_icache_prefetch drop_i        in  0.32 {fetch's flush (imem_flush_o, 30 %), one gate of glue}
  ib_icache_prefetch probe_gnt_i   in  0.39 {probe grant of ib_icache's RAM port priority (glue)}
  ib_icache_prefetch lfb_match_i   in  0.31 {from ib_icache_lfb pf_match_o}
  ib_icache_prefetch probe_req_o   out 0.37 {probe request masked by drop_i (35 ps after it)}
  ib_icache_prefetch create_o      out 0.78 {buffer for the candidate (93 ps after l_create_i)}
  ib_icache_prefetch line_o        out 0.15 {candidate register (112 ps), to ib_icache_lfb}
  ib_icache_lfb      l_line_i      in  0.15 {register l_addr_q of ib_icache's glue}
  ib_icache_lfb      pf_line_i     in  0.15 {from ib_icache_prefetch line_o}
  ib_icache_lfb      rd_blk_i      in  0.15 {register l_addr_q of ib_icache's glue}
  ib_icache_lfb      ic_en_i       in  0.15 {cache enable register ic_en_q (ib_csr cache_ctl_o)}
  ib_icache_lfb      alloc_lock_i  in  0.15 {allocation registers of ib_icache's glue, one compare}
  ib_icache_lfb      beat_i        in  0.15 {from ib_axi_imaster beat_o}
  ib_icache_lfb      beat_valid_i  in  0.15 {from ib_axi_imaster beat_valid_o}
  ib_icache_lfb      expire_i      in  0.15 {from ib_axi_imaster expire_o}
  ib_icache_lfb      quarantine_i  in  0.15 {from ib_axi_imaster quarantine_o}
  ib_icache_lfb      l_match_o     out 0.32 {line compare (320 ps after l_line_i), to the glue}
  ib_icache_lfb      l_match_idx_o out 0.31 {286 ps after l_line_i, to the glue's rd_idx_i select}
  ib_icache_lfb      pf_match_o    out 0.31 {278 ps after pf_line_i, to ib_icache_prefetch}
  ib_icache_lfb      alloc_idx_o   out 0.31 {lowest done buffer (301 ps after ic_en_i)}
  ib_icache_lfb      rd_idx_i      in  0.33 {l_match_idx_o or a register, one mux of the glue}
  ib_icache_lfb      rd_data_o     out 0.57 {block view (438 ps after rd_idx_i, 8 ps more after
                                           global routing), to the response}
  ib_icache_lfb      rd_err_o      out 0.54 {418 ps after rd_idx_i}
  ib_icache_lfb      rd_ready_o    out 0.53 {397 ps after rd_idx_i}
  ib_icache_lfb      hold_i        in  0.33 {requests waiting, masked by fetch's flush in the glue}
  ib_icache_lfb      alloc_rd_idx_i in 0.33 {alloc_idx_o or its register, one mux of the glue}
  ib_icache_lfb      alloc_rd_line_o out 0.47 {line of the buffer read (255 ps after
                                           alloc_rd_idx_i)}
  ib_icache_lfb      alloc_rd_data_o out 0.51 {its data (290 ps after alloc_rd_idx_i, 8 ps more
                                           after global routing)}
  ib_icache_lfb      alloc_rd_ok_o out 0.49 {its check (286 ps after alloc_rd_idx_i)}
  ib_icache_lfb      alloc_free_i  in  0.34 {allocation write grant of the glue behind fetch's
                                           flush}
  ib_icache_lfb      create_valid_i in 0.81 {demand miss or ib_icache_prefetch create_o (78 %), two
                                           gates of glue}
  ib_icache_lfb      create_kind_i in  0.72 {demand miss (behind ib_icache_lookup hit_o)}
  ib_icache_lfb      create_addr_i in  0.72 {selected by the demand miss}
  ib_icache_lfb      create_user_i in  0.72 {selected by the demand miss}
  ib_icache_lfb      fill_valid_o  out 0.88 {read request in the cycle of its buffer's creation
                                           (78 ps after create_valid_i), to ib_axi_imaster}
  ib_icache_lfb      fill_req_o    out 0.84 {with it (207 ps after create_kind_i)}
  ib_axi_imaster     fill_valid_i  in  0.88 {from ib_icache_lfb fill_valid_o, into the AR FIFO}
  ib_axi_imaster     fill_req_i    in  0.84 {from ib_icache_lfb fill_req_o, into the AR FIFO}
  ib_axi_imaster     beat_o        out 0.15 {R beat register (105 ps), to ib_icache_lfb}
  ib_axi_imaster     beat_valid_o  out 0.15 {register (102 ps)}
  ib_axi_imaster     expire_o      out 0.15 {register (141 ps)}
  ib_axi_imaster     quarantine_o  out 0.15 {register (147 ps)}
  ib_csr             cache_ctl_o   out 0.15 {cache control registers of ib_csr_cache (I-cache enable
                                           to ib_icache_lfb ic_en_i)}
  ib_ex_stage    me_o            out 0.20 {ME register, the memory slot with its registered
                                           trigger mark (325 ps), through ib_me_stage}
  ib_ex_stage    me_valid_o      out 0.20 {ME valid register (114 ps), to ib_me_stage me_valid_i}
  ib_ex_stage    mul_result_o    out 0.20 {multiplier's WB register (103 ps), to ib_me_stage}
  ib_me_stage    me_i            in  0.20 {from ib_ex_stage me_o}
  ib_me_stage    me_valid_i      in  0.20 {from ib_ex_stage me_valid_o}
  ib_me_stage    mul_result_i    in  0.20 {from ib_ex_stage mul_result_o}
  ib_commit      commit_redirect_dst_o out 0.15 {registered redirect copies (158 ps)}
  ib_me_stage    flush_i         in  0.15 {from ib_commit commit_redirect_dst_o}
  ib_me_stage    me_o            out 0.27 {me_i passed through (40 ps), to ib_ex_stage me_fwd_i}
  ib_ex_stage    me_fwd_i        in  0.27 {ME forwarding value, from ib_me_stage me_o}
  ib_me_stage    wb_o            out 0.20 {WB register (135 ps), to ib_commit wb_i}
  ib_me_stage    wb_v_o          out 0.26 {WB valid register masked by flush_i (47 ps after it)}
  ib_me_stage    wb_mul_o        out 0.26 {mul_result_i passed through (31 ps), to ib_commit}
  ib_commit      wb_i            in  0.20 {from ib_me_stage wb_o}
  ib_commit      wb_v_i          in  0.26 {from ib_me_stage wb_v_o}
  ib_commit      wb_mul_i        in  0.26 {from ib_me_stage wb_mul_o}
  ib_lsu         me_stall_o      out 0.50 {ME stall: both outcomes of the D-cache answer from
                                           registers, selected by dc_rsp_valid_i (74 ps after it)}
  ib_me_stage    me_stall_i      in  0.50 {from ib_lsu me_stall_o}
  ib_ex_stage    me_stall_i      in  0.50 {from ib_lsu me_stall_o}
  ib_me_stage    me_adv_o        out 0.60 {the inverse of me_stall_i (128 ps), to ib_lsu me_adv_i}
  ib_lsu         me_adv_i        in  0.60 {from ib_me_stage me_adv_o}
  ib_csr         rd_valid_i      in  0.62 {CSR read in ME: me_adv_o and me_v_o, one gate of glue}
  ib_csr         csr_rdata_o     out 0.20 {CSR read register (108 ps), to ib_commit csr_rdata_i}
  ib_commit      csr_rdata_i     in  0.20 {from ib_csr csr_rdata_o}
  ib_commit      rf_wdata_o      out 0.40 {WB result select (340 ps after wb_i, 144 ps after
                                           lsu_wb_result_i), to ib_idu and ib_ex_stage wb_fwd_i}
  ib_ex_stage    wb_fwd_i        in  0.40 {WB forwarding value, from ib_commit rf_wdata_o}
  ib_idu         rf_wdata_i      in  0.40 {register-file write data, from ib_commit rf_wdata_o}
  ib_lsu         wb_result_o     out 0.21 {load result: WB register through the alignment and
                                           extension (481 ps), to ib_commit lsu_wb_result_i}
  ib_commit      lsu_wb_result_i in  0.21 {from ib_lsu wb_result_o}
  ib_commit      csr_valid_o     out 0.40 {CSR write of WB slot 0 (218 ps after wb_v_i), to ib_csr}
  ib_csr         csr_valid_i     in  0.40 {from ib_commit csr_valid_o}
  ib_csr         csr_illegal_o   out 0.45 {registered check gated by csr_valid_i (39 ps)}
  ib_commit      csr_illegal_i   in  0.45 {from ib_csr csr_illegal_o}
  ib_csr         csr_flush_o     out 0.55 {refetch decision of the WB CSR write (478 ps after
                                           csr_op_i)}
  ib_commit      csr_flush_i     in  0.55 {from ib_csr csr_flush_o}
  ib_commit      rf_we_o         out 0.70 {WB decision (up to 586 ps after its inputs), to ib_idu}
  ib_commit      lsu_wb_valid_o  out 0.70 {WB decision, to ib_lsu wb_valid_i}
  ib_commit      lsu_wb_commit_o out 0.70 {WB decision, to ib_lsu wb_commit_i}
  ib_commit      csr_commit_o    out 0.70 {WB decision, to ib_csr csr_commit_i}
  ib_commit      trap_valid_o    out 0.70 {WB decision, to ib_csr trap_valid_i}
  ib_commit      trap_cause_o    out 0.70 {WB decision, to ib_csr trap_cause_i}
  ib_commit      trap_epc_o      out 0.70 {WB decision, to ib_csr trap_epc_i}
  ib_commit      trap_tval_o     out 0.70 {WB decision, to ib_csr trap_tval_i}
  ib_commit      nmi_valid_o     out 0.70 {WB decision, to ib_csr nmi_valid_i}
  ib_commit      nmi_epc_o       out 0.70 {WB decision, to ib_csr nmi_epc_i}
  ib_commit      mret_o          out 0.70 {WB decision, to ib_csr mret_i}
  ib_commit      mnret_o         out 0.70 {WB decision, to ib_csr mnret_i}
  ib_commit      instret_o       out 0.70 {WB decision, to ib_csr instret_i}
  ib_commit      fence_i_o       out 0.70 {WB decision, to ib_csr fence_i_i}
  ib_commit      perf_intr_o     out 0.70 {WB decision, to the counters, ib_csr perf_i}
  ib_commit      perf_exc_o      out 0.70 {WB decision, to the counters, ib_csr perf_i}
  ib_commit      commit_o        out 0.70 {WB decision, to ib_core_fp (none in channel)}
  ib_commit      wfi_o           out 0.70 {WB decision, to ib_wfi (ib_core's glue)}
  ib_commit      dbg_abs_wb_o    out 0.70 {WB decision, to ib_dbg_abs (ib_core_wb's glue)}
  ib_commit      dbg_abs_exc_o   out 0.70 {WB decision, to ib_dbg_abs (ib_core_wb's glue)}
  ib_commit      dbg_enter_o     out 0.70 {WB decision, to ib_dbg_core (ib_core's glue)}
  ib_commit      dbg_enter_cause_o out 0.70 {WB decision, to ib_dbg_core}
  ib_commit      dbg_enter_pc_o  out 0.70 {WB decision, to ib_dbg_core}
  ib_idu         rf_we_i         in  0.70 {from ib_commit rf_we_o}
  ib_lsu         wb_valid_i      in  0.70 {from ib_commit lsu_wb_valid_o}
  ib_lsu         wb_commit_i     in  0.70 {from ib_commit lsu_wb_commit_o}
  ib_csr         csr_commit_i    in  0.70 {from ib_commit csr_commit_o}
  ib_csr         trap_valid_i    in  0.70 {from ib_commit trap_valid_o}
  ib_csr         trap_cause_i    in  0.70 {from ib_commit trap_cause_o}
  ib_csr         trap_epc_i      in  0.70 {from ib_commit trap_epc_o}
  ib_csr         trap_tval_i     in  0.70 {from ib_commit trap_tval_o}
  ib_csr         nmi_valid_i     in  0.70 {from ib_commit nmi_valid_o}
  ib_csr         nmi_epc_i       in  0.70 {from ib_commit nmi_epc_o}
  ib_csr         mret_i          in  0.70 {from ib_commit mret_o}
  ib_csr         mnret_i         in  0.70 {from ib_commit mnret_o}
  ib_csr         instret_i       in  0.70 {from ib_commit instret_o}
  ib_csr         fence_i_i       in  0.70 {from ib_commit fence_i_o}
  ib_csr         perf_i          in  0.82 {events, among them ib_commit perf_intr_o, perf_exc_o and
                                           ib_idu perf_dual_issue_o, straight into the event
                                           register of ib_counters}
  ib_idu         is_o            out 0.88 {issued operands: bypass of the register-file write
                                           (337 ps after rf_we_i), to ib_ex_stage is_i}
  ib_ex_stage    is_i            in  0.88 {from ib_idu is_o}
  ib_ex_stage    lsu_rs1_o       out 0.55 {forwarded base register (236 ps after wb_fwd_i)}
  ib_ex_stage    fpu_rs1_o       out 0.55 {the same for the FP unit (ib_core_fp; none in channel)}
  ib_ex_stage    lsu_rs2_o       out 0.55 {forwarded store data (209 ps after wb_fwd_i)}
  ib_lsu         ex_rs1_i        in  0.55 {from ib_ex_stage lsu_rs1_o}
  ib_lsu         ex_rs2_i        in  0.55 {from ib_ex_stage lsu_rs2_o}
  ib_dbg_trig    ex_rs1_i        in  0.55 {from ib_ex_stage lsu_rs1_o}
  ib_dbg_trig    de_fire_o       out 0.70 {compare of the DE pcs (681 ps after de_pc_i, 796 ps
                                           after cfg_i)}
  ib_dbg_trig    de_halt_o       out 0.70 {with de_fire_o}
  ib_idu         trig_fire_i     in  0.70 {from ib_dbg_trig de_fire_o}
  ib_idu         trig_halt_i     in  0.70 {from ib_dbg_trig de_halt_o}
  ib_dbg_trig    ex_fire_o       out 0.95 {address add and compare (815 ps after ex_rs1_i)}
  ib_dbg_trig    ex_halt_o       out 0.95 {with ex_fire_o}
  ib_dbg_trig    ex_addr_o       out 0.95 {effective address, with ex_fire_o}
  ib_ex_stage    trig_fire_i     in  0.95 {from ib_dbg_trig ex_fire_o, straight into a register
                                           beside the ME register (70 ps)}
  ib_ex_stage    trig_halt_i     in  0.95 {from ib_dbg_trig ex_halt_o, into its own register}
  ib_ex_stage    trig_addr_i     in  0.95 {from ib_dbg_trig ex_addr_o, into its own register}
  ib_ex_stage    flush_i         in  0.20 {from ib_commit commit_redirect_dst_o}
  ib_ex_stage    ex_ready_o      out 0.73 {EX advance, 477 ps after me_stall_i (at 50 %): the
                                           buffer tree of the EX and ME register enables}
  ib_ex_stage    ex_adv_o        out 0.73 {the same net as ex_ready_o, to ib_lsu ex_adv_i}
  ib_idu         ex_ready_i      in  0.73 {from ib_ex_stage ex_ready_o}
  ib_lsu         ex_adv_i        in  0.73 {from ib_ex_stage ex_adv_o}
  ib_ex_stage    fpu_req_o       out 0.60 {ex_adv without the FP wait, to ib_core_fp (none in
                                           channel)}
  ib_ex_stage    lsu_valid_o     out 0.40 {memory uop in EX, 298 ps after flush_i (the EX kill)}
  ib_lsu         ex_valid_i      in  0.40 {from ib_ex_stage lsu_valid_o}
  ib_dbg_trig    ex_mem_op_i     in  0.40 {the uop's memory operation gated by ib_ex_stage
                                           lsu_valid_o (one gate of ib_core's glue)}
  ib_ex_stage    ex_dst_o        out 0.35 {EX destinations, valid bits gated by the EX kill}
  ib_idu         ex_dst_i        in  0.35 {from ib_ex_stage ex_dst_o}
  ib_idu         de_take_o       out 0.83 {take, ex_ready_i selecting between the take with and
                                           without issue (192 ps after it), through ib_core_fe's
                                           halted gate, to ib_fetch de_take_i}
  ib_fetch       de_take_i       in  0.83 {from ib_idu de_take_o}
  ib_idu         is_valid_o      out 0.52 {offer behind the scoreboard compare of ex_dst_i (347 ps
                                           after it), to ib_ex_stage is_valid_i}
  ib_ex_stage    is_valid_i      in  0.52 {from ib_idu is_valid_o, into the EX valid register}
  ib_idu         perf_dual_issue_o out 0.82 {event: the offer and ex_ready_i (93 ps after it), to
                                           ib_csr perf_i}
  ib_idu         perf_issue_stall_o out 0.82 {event: ex_ready_i last (186 ps after it)}
  ib_idu         perf_load_use_o out 0.50 {event behind the scoreboard compare of ex_dst_i}
  ib_idu         perf_issue_empty_o out 0.40 {event gated by flush_i (114 ps after it), to ib_csr
                                           perf_i and ib_core's glue (fetch_nonspec_o)}
  ib_idu         de_redirect_valid_o out 0.40 {decode redirect masked by flush_i, to ib_core's
                                           glue (fetch_nonspec_o)}
  ib_idu         de_redirect_dst_o out 0.15 {registered decode redirect copies (102 to 153 ps)}
  ib_fetch       de_redirect_dst_i in 0.15 {from ib_idu de_redirect_dst_o}
  ib_ex_stage    perf_div_busy_o out 0.40 {divide wait of the pair in EX, gated by the EX kill,
                                           to ib_csr perf_i (at 82 %)}
  ib_csr         dbg_mode_i      in  0.20 {debug mode: register halted_q of ib_dbg_core (ib_core's
                                           glue), through ib_csr to data_priv_o}
}

# Ports tied to a constant by the parent in a configuration: unit, port, value, configuration
# (the Verilog define of syn/config.mk), and why. Laid out alone the unit has the port; in the
# chip its paths do not exist, so the port is held at its value (set_case_analysis), not timed.
set ib_port_const {
  ib_commit      wb_fpu_i        0   IB_CFG_CHANNEL {no FP unit in channel: ib_core_be ties the FP
                                                     unit's WB result to 0}
}

# Clocks.
set clk_defs [list clk_i core_clk $clk_period dbg_pclk_i dbg_clk $dbg_period \
                pclk_i dbg_clk $dbg_period wdt_clk_i wdt_clk $wdt_period]
set clk_ports {}
set clk_names {}
foreach {port name period} $clk_defs {
  set p [get_ports -quiet $port]
  if { [llength $p] > 0 } {
    create_clock -name $name -period $period $p
    lappend clk_ports $port
    lappend clk_names $name
    set clk_per($name) $period
  }
}
if { [llength $clk_ports] == 0 } {
  # A combinational unit: its ports are timed against the core clock that its neighbours use.
  create_clock -name core_clk -period $clk_period
  lappend clk_names core_clk
  set clk_per(core_clk) $clk_period
}

# Ports of the debug and watchdog domains go by name: the APB signals and the debug reset to
# dbg_clk, the watchdog reset to wdt_clk; every other port belongs to core_clk.
set dbg_in  [get_ports -quiet {dbg_presetn_i dbg_psel_i dbg_penable_i dbg_paddr_i* dbg_pwrite_i
                               dbg_pwdata_i* dbg_pstrb_i* dbg_pprot_i* presetn_i psel_i
                               penable_i paddr_i* pwrite_i pwdata_i* pstrb_i* pprot_i*}]
set dbg_out [get_ports -quiet {dbg_pready_o dbg_prdata_o* dbg_pslverr_o pready_o prdata_o*
                               pslverr_o}]
set wdt_in  [get_ports -quiet {wdt_rst_ni}]
set core_in [delete_from_list [all_inputs] \
               [concat [get_ports -quiet $clk_ports] $dbg_in $wdt_in]]
set core_out [delete_from_list [all_outputs] $dbg_out]

# Reference pin of each clock's port delays (see the head of the file): the clock pin of the
# first rising-edge flop of the clock, by name (macros left out); none for the virtual clock of a
# combinational unit, whose neighbours' registers are then timed from the ideal clock, as its
# paths are.
foreach name $clk_names {
  set ref_pins($name) {}
  set ref_list {}
  foreach pin [all_registers -rise_clock [get_clocks $name] -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [string match {DFF*} [get_property $cell ref_name]]
         || [string match {SDF*} [get_property $cell ref_name]] } {
      lappend ref_list [get_full_name $pin]
    }
  }
  if { [llength $ref_list] > 0 } {
    set ref_pins($name) [list -reference_pin [get_pins [lindex [lsort $ref_list] 0]]]
  }
}

# Ordinary budget, setup (max) and hold (min). A port has one delay object per clock edge in
# OpenSTA: every delay of a port names the same reference pin.
proc ib_in_delays { ports clk period } {
  global io_pct io_min_in ref_pins
  if { [llength $ports] > 0 } {
    set_input_delay -max [expr {$period * $io_pct}] -clock $clk {*}$ref_pins($clk) $ports
    set_input_delay -min $io_min_in -clock $clk {*}$ref_pins($clk) $ports
  }
}
proc ib_out_delays { ports clk period } {
  global io_pct ref_pins
  if { [llength $ports] > 0 } {
    set_output_delay -max [expr {$period * (1.0 - $io_pct)}] -clock $clk {*}$ref_pins($clk) \
      $ports
    set_output_delay -min 0 -clock $clk {*}$ref_pins($clk) $ports
  }
}
ib_in_delays $core_in core_clk $clk_period
ib_out_delays $core_out core_clk $clk_period
ib_in_delays $dbg_in dbg_clk $dbg_period
ib_out_delays $dbg_out dbg_clk $dbg_period
ib_in_delays $wdt_in wdt_clk $wdt_period

# Stated budgets of this unit (core clock ports only), replacing the ordinary setup delay.
foreach {unit port dir pct why} $ib_port_budget {
  if { $unit ne [current_design] } {
    continue
  }
  set p [get_ports -quiet $port]
  if { [llength $p] == 0 } {
    error "ib_unit.sdc: $unit has no port $port (ib_port_budget)"
  }
  if { $dir eq "in" } {
    set_input_delay -max [expr {$clk_period * $pct}] -clock core_clk {*}$ref_pins(core_clk) $p
  } else {
    set_output_delay -max [expr {$clk_period * (1.0 - $pct)}] -clock core_clk \
      {*}$ref_pins(core_clk) $p
  }
}

# Constant ports of this configuration.
foreach {unit port value define why} $ib_port_const {
  if { $unit eq [current_design] && [info exists ::env(VERILOG_DEFINES)]
       && [lsearch -exact $::env(VERILOG_DEFINES) "-D$define"] >= 0 } {
    set_case_analysis $value [get_ports $port]
  }
}

# Inputs are driven by a small buffer, not by an ideal source; outputs drive a small load.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $dbg_in $wdt_in]
set_load $io_load [all_outputs]

# Clock-domain crossings. The domains meet only in the common cells: the data register of
# ib_cdc_handshake (held stable while its request is up, captured two or more destination
# cycles after it was written) and the first flop of ib_sync (sync_q, request, acknowledge,
# toggle and level synchronizers) or of ib_rst_sync. Such a path has no clock relationship, but
# its delay must stay below one destination period, or the data could still be changing when
# the synchronized request lets the destination capture it and a synchronizer would lose a
# cycle of its resolution time. OpenSTA has no -datapath_only: the nearest form is
# set_max_delay -ignore_clock_latency (the delay from the launching register's clock pin to the
# capturing register, without the clock trees), on every path from one clock to the other. The
# asynchronous clock groups are left out, since they would override it as a false path. Hold is
# not checked across domains (no clock relationship): set_false_path -hold.
foreach src $clk_names {
  foreach dst $clk_names {
    if { $src ne $dst } {
      set_max_delay -ignore_clock_latency -from [get_clocks $src] -to [get_clocks $dst] \
        $clk_per($dst)
      set_false_path -hold -from [get_clocks $src] -to [get_clocks $dst]
    }
  }
}
