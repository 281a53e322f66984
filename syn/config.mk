# Nagoya-BF in the OpenROAD flow for IHP SG13G2
NBF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NBF_NCH   ?= 64
NBF_NBEAM ?= 4

export DESIGN_NAME     = nbf_top
export DESIGN_NICKNAME = nbf_$(NBF_NCH)x$(NBF_NBEAM)
export PLATFORM        = ihp-sg13g2

# Sources
export VERILOG_FILES        = $(addprefix $(NBF_ROOT)/,$(filter rtl/%.sv,$(shell cat $(NBF_ROOT)/rtl/nbf.f)))
export VERILOG_INCLUDE_DIRS = $(NBF_ROOT)/rtl
export VERILOG_DEFINES      = -D NBF_SRAM_MACRO
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_SLANG_ARGS     = -G NCH=$(NBF_NCH) -G NBEAM=$(NBF_NBEAM)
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
