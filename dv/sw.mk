# sw.mk: bare-metal test programs of dv/tests/cases, built per configuration with gcc for
# riscv64-unknown-elf (32-bit ISA string, -mabi=ilp32, -nostdlib, -O2), the project's crt0.S and
# linker script. Outputs in $(TB_SW_DIR)/<cfg>/: <prog>.elf, .vmem (objcopy verilog, bytes),
# .sym (nm), .dis (objdump).
# Layout: ftl images leave the low 8 KiB of ITCM and 4 KiB of DTCM unused (code from 0x2000, data
# from 0x1000_1000) so that the same ELF also runs on Spike, whose debug module, boot ROM and
# UART occupy those addresses; channel images (8 KiB TCMs) start at the TCM bases.
# The layouts ftl-axi and channel-axi ($(TB_SW_DIR)/<cfg>-axi/) run the programs of
# TB_AXI_PROGS from AXI memory through the I-cache (ib_link_axi.ld: code from 0x8000_0000, the
# section .devtext in the AXI device region at 0x6000_0000, read-only data and data in DTCM),
# compiled with IB_TB_CODE_AXI defined. Programs named ic_* are built only in these layouts.

TB_SW_DIR   ?= $(TB_BUILD)/sw
TB_CASES    := dv/tests/cases
RV_PREFIX   ?= riscv64-unknown-elf-
RV_CC       := $(RV_PREFIX)gcc
RV_MARCH    := rv32imac_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom
RV_CFLAGS   := -march=$(RV_MARCH) -mabi=ilp32 -mcmodel=medlow -nostdlib -nostartfiles -ffreestanding \
               -O2 -g -Wall -Werror -fno-builtin -I$(TB_CASES)
# The FP programs (fp_*) are built with F in the ISA string in both configurations: they run on
# the FP unit in ftl; fp_off also runs in channel, where every F instruction is illegal.
RV_MARCH_F  := rv32imafc_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom
rv_cflags    = $(if $(filter fp_%,$(1)),$(subst -march=$(RV_MARCH),-march=$(RV_MARCH_F),\
                 $(RV_CFLAGS)),$(RV_CFLAGS))
RV_LDFLAGS  := -Wl,--no-relax -Wl,--gc-sections
TB_SW_LAYOUT_ftl     := -T $(TB_CASES)/ib_link.ld -Wl,--defsym=ITCM_ORG=0x2000 -Wl,--defsym=ITCM_LEN=0x1e000 \
                        -Wl,--defsym=DTCM_ORG=0x10001000 -Wl,--defsym=DTCM_LEN=0x1f000
TB_SW_LAYOUT_channel := -T $(TB_CASES)/ib_link.ld -Wl,--defsym=ITCM_ORG=0x0 \
                        -Wl,--defsym=ITCM_LEN=0x2000 \
                        -Wl,--defsym=DTCM_ORG=0x10000000 -Wl,--defsym=DTCM_LEN=0x2000 \
                        -DIB_TB_SMALL_TCM
TB_SW_AXI_CODE       := -T $(TB_CASES)/ib_link_axi.ld -Wl,--defsym=CODE_ORG=0x80000000 \
                        -Wl,--defsym=CODE_LEN=0x100000 -Wl,--defsym=DEV_ORG=0x60000000 \
                        -DIB_TB_CODE_AXI
TB_SW_LAYOUT_ftl-axi := $(TB_SW_AXI_CODE) \
                        -Wl,--defsym=DTCM_ORG=0x10001000 -Wl,--defsym=DTCM_LEN=0x1f000
TB_SW_LAYOUT_channel-axi := $(TB_SW_AXI_CODE) \
                        -Wl,--defsym=DTCM_ORG=0x10000000 -Wl,--defsym=DTCM_LEN=0x2000 \
                        -DIB_TB_SMALL_TCM
# Per-program layouts (TB_SW_LAYOUT_<cfg>_<prog>): dc_ftl_kernel has its data in AXI memory.
TB_SW_LAYOUT_ftl_dc_ftl_kernel     := -T $(TB_CASES)/ib_link.ld \
                                      -Wl,--defsym=ITCM_ORG=0x2000 -Wl,--defsym=ITCM_LEN=0x1e000 \
                                      -Wl,--defsym=DTCM_ORG=0x80000000 -Wl,--defsym=DTCM_LEN=0x10000
TB_SW_LAYOUT_channel_dc_ftl_kernel := -T $(TB_CASES)/ib_link.ld \
                                      -Wl,--defsym=ITCM_ORG=0x0 -Wl,--defsym=ITCM_LEN=0x2000 \
                                      -Wl,--defsym=DTCM_ORG=0x80000000 -Wl,--defsym=DTCM_LEN=0x10000 \
                                      -DIB_TB_SMALL_TCM

TB_PROG_SRCS := $(filter-out $(TB_CASES)/crt0.S,$(wildcard $(TB_CASES)/*.S $(TB_CASES)/*.c))
TB_ALL_PROGS := $(sort $(basename $(notdir $(TB_PROG_SRCS))))
# Programs named cl_* run on the two-core cluster (dv/cluster, dv/cluster_smoke), not on
# ib_top.
TB_PROGS     := $(filter-out ic_% cl_%,$(TB_ALL_PROGS))
TB_AXI_PROGS := c_mix ftl_kernel branch_bench fetch_dbl trace_mix smepmp $(filter ic_%,$(TB_ALL_PROGS))
TB_SW_DEPS   := $(TB_CASES)/crt0.S $(TB_CASES)/ib_link.ld $(TB_CASES)/ib_link_axi.ld \
                $(wildcard $(TB_CASES)/*.h)

# $(1) config, $(2) program
define tb_sw_rules
$(TB_SW_DIR)/$(1)/$(2).elf: $(wildcard $(TB_CASES)/$(2).S $(TB_CASES)/$(2).c) $(TB_SW_DEPS)
	@mkdir -p $$(@D)
	$(RV_CC) $(call rv_cflags,$(2)) $(RV_LDFLAGS) $(or $(TB_SW_LAYOUT_$(1)_$(2)),$(TB_SW_LAYOUT_$(1))) $(TB_CASES)/crt0.S \
	  $$(filter %.S %.c,$$(filter-out $(TB_CASES)/crt0.S,$$^)) -o $$@
$(TB_SW_DIR)/$(1)/$(2).vmem: $(TB_SW_DIR)/$(1)/$(2).elf
	$(RV_PREFIX)objcopy -O verilog $$< $$@
	$(RV_PREFIX)nm $$< > $$(@:.vmem=.sym)
	$(RV_PREFIX)objdump -d $$< > $$(@:.vmem=.dis)
endef

$(foreach c,ftl channel,$(foreach p,$(TB_PROGS),$(eval $(call tb_sw_rules,$(c),$(p)))))
$(foreach c,ftl-axi channel-axi,$(foreach p,$(TB_AXI_PROGS),$(eval $(call tb_sw_rules,$(c),$(p)))))

.PHONY: sw-ftl sw-channel sw-ftl-axi sw-channel-axi
sw-ftl: $(addprefix $(TB_SW_DIR)/ftl/,$(addsuffix .vmem,$(TB_PROGS)))
sw-channel: $(addprefix $(TB_SW_DIR)/channel/,$(addsuffix .vmem,$(TB_PROGS)))
sw-ftl-axi: $(addprefix $(TB_SW_DIR)/ftl-axi/,$(addsuffix .vmem,$(TB_AXI_PROGS)))
sw-channel-axi: $(addprefix $(TB_SW_DIR)/channel-axi/,$(addsuffix .vmem,$(TB_AXI_PROGS)))
