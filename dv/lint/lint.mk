# -----------------------------------------------------------------------------
# dv/lint/lint.mk : Verilator -Wall and slang over the testbenches
# -----------------------------------------------------------------------------
# Each testbench is linted with the sources of its simulation build. Verilator
# waivers are in gdb_tb_lint.vlt and slang waivers in gdb_tb_slang.f, each
# with its reason.

LINT_TB_VLT   := $(GDB_ROOT)/rtl/lint/gdb_lint.vlt $(GDB_ROOT)/dv/lint/gdb_tb_lint.vlt
LINT_TB_SLANG := -f $(GDB_ROOT)/dv/lint/gdb_tb_slang.f
LINT_TB_UNIT  := $(GDB_ROOT)/dv/unit
LINT_TB_COM   := $(GDB_ROOT)/dv/tb/common
LINT_TB_RTL   := --timescale 1ns/1ps -f $(GDB_ROOT)/dv/macros/macros.f -f $(GDB_ROOT)/rtl/common.f \
                 -I$(LINT_TB_COM)

# Sources and top module of each testbench. The unit testbenches set a
# timescale and the RTL does not, so their builds get a default one.
LINT_SRC_top     := -f $(GDB_ROOT)/dv/macros/macros.f -I$(GDB_ROOT)/dv/tb -I$(GDB_ROOT)/rtl/common \
                    -f $(GDB_ROOT)/rtl/gdb_top.f $(TOP_SV)
LINT_TOP_top     := gdb_tb_top
LINT_SRC_chain   := -f $(GDB_ROOT)/dv/macros/macros.f -I$(CHAIN_TB) -I$(LINT_TB_COM) \
                    -I$(GDB_ROOT)/rtl/common -f $(GDB_ROOT)/rtl/gdb_top.f $(CHAIN_SV)
LINT_TOP_chain   := gdb_tb_chain
LINT_SRC_bfm     := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/bfm/bfm.f $(LINT_TB_UNIT)/bfm/tb_gdb_bfm.sv
LINT_TOP_bfm     := tb_gdb_bfm
LINT_SRC_cmd     := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/cmd/cmd.f $(GDB_ROOT)/rtl/bfm/gdb_bfm_pkg.sv \
                    $(GDB_ROOT)/rtl/bfm/gdb_bfm_tables.sv \
                    $(LINT_TB_COM)/gdb_axi_mem.sv $(LINT_TB_COM)/gdb_axil_drv.sv \
                    $(LINT_TB_UNIT)/cmd/tb_cmd.sv
LINT_TOP_cmd     := tb_cmd
LINT_SRC_cmd_cal := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/ingress/ingress.f \
                    $(GDB_ROOT)/rtl/cmd/gdb_cmd_cal.sv $(LINT_TB_UNIT)/cmd/tb_gdb_cmd_cal.sv
LINT_TOP_cmd_cal := tb_gdb_cmd_cal
LINT_SRC_csc     := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/csc/csc.f $(LINT_TB_UNIT)/csc/tb_gdb_csc.sv
LINT_TOP_csc     := tb_gdb_csc
LINT_SRC_ctrn    := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/ctrn/ctrn.f $(LINT_TB_UNIT)/ctrn/tb_gdb_ctrn.sv
LINT_TOP_ctrn    := tb_gdb_ctrn
LINT_SRC_fdly    := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/fdly/fdly.f $(LINT_TB_UNIT)/fdly/tb_gdb_fdly.sv
LINT_TOP_fdly    := tb_gdb_fdly
LINT_SRC_fft_a   := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/fft_a/fft_a.f $(LINT_TB_UNIT)/fft_a/tb_gdb_fft_a.sv
LINT_TOP_fft_a   := tb_gdb_fft_a
LINT_SRC_fft_s   := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/fft_s/fft_s.f $(LINT_TB_UNIT)/fft_s/tb_gdb_fft_s.sv
LINT_TOP_fft_s   := tb_gdb_fft_s
LINT_SRC_ingress := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/ingress/ingress.f \
                    $(LINT_TB_UNIT)/ingress/tb_gdb_ingress.sv
LINT_TOP_ingress := tb_gdb_ingress
LINT_SRC_mon     := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/mon/mon.f $(LINT_TB_UNIT)/mon/tb_gdb_mon.sv
LINT_TOP_mon     := tb_gdb_mon
LINT_SRC_covar   := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/covar/covar.f $(LINT_TB_UNIT)/covar/tb_gdb_covar.sv
LINT_TOP_covar   := tb_gdb_covar
LINT_SRC_pfb_a   := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/pfb_a/pfb_a.f $(LINT_TB_UNIT)/pfb_a/tb_gdb_pfb_a.sv
LINT_TOP_pfb_a   := tb_gdb_pfb_a
LINT_SRC_pfb_s   := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/pfb_s/pfb_s.f $(LINT_TB_UNIT)/pfb_s/tb_gdb_pfb_s.sv
LINT_TOP_pfb_s   := tb_gdb_pfb_s
LINT_SRC_scrub   := $(LINT_TB_RTL) $(SCRUB_RTL) $(LINT_TB_UNIT)/scrub/tb_gdb_scrub.sv
LINT_TOP_scrub   := tb_gdb_scrub
LINT_SRC_sw      := $(LINT_TB_RTL) -f $(GDB_ROOT)/rtl/sw/sw.f $(LINT_TB_UNIT)/sw/tb_gdb_sw.sv
LINT_TOP_sw      := tb_gdb_sw

LINT_TB_NAMES := top chain bfm cmd cmd_cal csc ctrn fdly fft_a fft_s ingress mon covar pfb_a pfb_s scrub sw

.PHONY: lint-tb $(addprefix lint-tb-,$(LINT_TB_NAMES))
lint-tb: $(addprefix lint-tb-,$(LINT_TB_NAMES))

$(addprefix lint-tb-,$(LINT_TB_NAMES)): lint-tb-%:
	$(VERILATOR) --lint-only -Wall --timing $(LINT_TB_VLT) $(LINT_SRC_$*) --top-module $(LINT_TOP_$*)
	$(SLANG) $(LINT_SRC_$*) --top $(LINT_TOP_$*) -Werror --error-limit 50 $(LINT_TB_SLANG)
