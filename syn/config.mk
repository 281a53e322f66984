# Nagoya-BF in the OpenROAD flow for IHP SG13G2
NBF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NBF_NCH   ?= 64
NBF_NBEAM ?= 4
NBF_UNIT  ?=
NBF_BLOCK ?= rx

export PLATFORM = ihp-sg13g2

# Layout units
# Each unit is laid out alone at the smallest size its parameters allow. The
# table fetch keeps NCH = 16 because its code rows must match a macro width.
nbf_unit_stream_out  := nbf_stream_out
nbf_unit_line_ctrl   := nbf_line_ctrl NCH=2 NBEAM=2
nbf_unit_regs        := nbf_regs NCH=2
nbf_unit_ingest      := nbf_ingest NCH=2
nbf_unit_delay_gen   := nbf_delay_gen NCH=2 NBEAM=2
nbf_unit_interp      := nbf_interp NCH=2 NBEAM=2
nbf_unit_sum         := nbf_sum NCH=2 NBEAM=2
nbf_unit_table_fetch := nbf_table_fetch NCH=16 NBEAM=2
nbf_unit_sample_mem  := nbf_sample_mem NCH=2 NBEAM=2

nbf_file_list := rtl/nbf.f

ifeq ($(NBF_BLOCK),tx)
export DESIGN_NAME      = nbf_tx_top
export DESIGN_NICKNAME  = nbf_tx_$(NBF_NCH)
export SYNTH_SLANG_ARGS = -G NCH=$(NBF_NCH)
nbf_file_list := rtl/nbf_tx.f
else ifeq ($(NBF_UNIT),)
export DESIGN_NAME      = nbf_top
export DESIGN_NICKNAME  = nbf_$(NBF_NCH)x$(NBF_NBEAM)
export SYNTH_SLANG_ARGS = -G NCH=$(NBF_NCH) -G NBEAM=$(NBF_NBEAM)
else
nbf_unit := $(nbf_unit_$(NBF_UNIT))
ifeq ($(nbf_unit),)
$(error Unknown layout unit '$(NBF_UNIT)')
endif
export DESIGN_NAME      = $(firstword $(nbf_unit))
export DESIGN_NICKNAME  = $(NBF_UNIT)
export SYNTH_SLANG_ARGS = $(addprefix -G ,$(wordlist 2,3,$(nbf_unit)))
endif

# Sources
export VERILOG_FILES        = $(addprefix $(NBF_ROOT)/,$(filter rtl/%.sv,$(shell cat $(NBF_ROOT)/$(nbf_file_list))))
export VERILOG_INCLUDE_DIRS = $(NBF_ROOT)/rtl
export VERILOG_DEFINES      = -D NBF_SRAM_MACRO
export SYNTH_HDL_FRONTEND   = slang
export SDC_FILE             = $(NBF_ROOT)/syn/constraint.sdc

# Synthesis
# With abc inside the generic synth script, adders come out as slow ripple
# chains. The flow maps them to Kogge-Stone carry logic and runs its own
# timed abc pass afterwards.
export SYNTH_ARGS = -noabc

# SRAM macros
# The list follows the shapes that nbf_sram_1p and nbf_sram_2p map. Their
# views come from the PDK, never from the flow's platform folder.
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ohE 'RM_IHPSG13_[0-9A-Za-z_]+' \
                 $(NBF_ROOT)/rtl/nbf_sram_1p.sv $(NBF_ROOT)/rtl/nbf_sram_2p.sv))

export CORNERS              = slow fast
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Layout
export HOLD_SLACK_MARGIN = 0.2
export PDN_TCL           = $(NBF_ROOT)/syn/pdn.tcl
export MACRO_PLACE_HALO  = 10 10

ifeq ($(NBF_UNIT),sample_mem)
export DIE_AREA  = 0 0 900 700
export CORE_AREA = 25 25 875 675
else ifeq ($(NBF_UNIT),table_fetch)
export DIE_AREA  = 0 0 1300 1150
export CORE_AREA = 25 25 1275 1125
# At the platform's density the cells crowd the macro pins, and global routing
# overflowed on Metal2 and Metal3 there at 17 % average use
export PLACE_DENSITY = 0.40
else
export CORE_UTILIZATION = 40
endif

export PRE_CTS_TCL           = $(NBF_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(NBF_ROOT)/syn/pnr_repair.tcl
export POST_FINAL_REPORT_TCL = $(NBF_ROOT)/syn/pnr_signoff.tcl
