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
# The transmit beamformer is laid out whole at 16 elements
nbf_unit_tx          := nbf_tx_top NCH=16
# The I/Q and color-flow processor, unit by unit at one beam
nbf_unit_flow_regs      := nbf_flow_regs NBEAM=1
nbf_unit_flow_framer    := nbf_flow_framer NBEAM=1
nbf_unit_flow_mixer     := nbf_flow_mixer NBEAM=1
nbf_unit_flow_decimator := nbf_flow_decimator NBEAM=1
nbf_unit_flow_corr      := nbf_flow_corr NBEAM=1
nbf_unit_flow_estimator := nbf_flow_estimator NBEAM=1
nbf_unit_flow_output    := nbf_flow_output NBEAM=1

nbf_file_list := rtl/nbf.f

ifeq ($(NBF_BLOCK),tx)
export DESIGN_NAME      = nbf_tx_top
export DESIGN_NICKNAME  = nbf_tx_$(NBF_NCH)
export SYNTH_SLANG_ARGS = -G NCH=$(NBF_NCH)
nbf_file_list := rtl/nbf_tx.f
else ifeq ($(NBF_BLOCK),flow)
export DESIGN_NAME      = nbf_flow_top
export DESIGN_NICKNAME  = nbf_flow_$(NBF_NBEAM)
export SYNTH_SLANG_ARGS = -G NBEAM=$(NBF_NBEAM)
nbf_file_list := rtl/nbf_flow.f
# Two arrays pass the flow's 4,096-bit memory limit and are meant as logic:
# the mixer's sine table (a constant of 1,025 x 15 bits that synthesis reads
# as a ROM) and the 64-beat output FIFO (64 x 66 flops). The ensemble memory
# is in SRAM macros.
export SYNTH_MEMORY_MAX_BITS = 32768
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
ifeq ($(NBF_UNIT),tx)
nbf_file_list := rtl/nbf_tx.f
else ifneq ($(filter flow_%,$(NBF_UNIT)),)
nbf_file_list := rtl/nbf_flow.f
endif
# The sine table and the output FIFO, as in the whole processor
ifneq ($(filter flow_mixer flow_output,$(NBF_UNIT)),)
export SYNTH_MEMORY_MAX_BITS = 32768
endif
export DESIGN_NICKNAME  = $(NBF_UNIT)
export SYNTH_SLANG_ARGS = $(addprefix -G ,$(wordlist 2,3,$(nbf_unit)))
endif

# Sources
export VERILOG_FILES        = $(addprefix $(NBF_ROOT)/,$(filter rtl/%.sv,$(shell cat $(NBF_ROOT)/$(nbf_file_list))))
export VERILOG_INCLUDE_DIRS = $(NBF_ROOT)/rtl
export VERILOG_DEFINES      = -D NBF_SRAM_MACRO
export SYNTH_HDL_FRONTEND   = slang
export SDC_FILE             = $(NBF_ROOT)/syn/constraint.sdc

# Block tops take the port budgets of a block, and a unit laid out alone those
# of a unit (see syn/constraint.sdc). The transmit beamformer is laid out whole.
ifneq ($(filter-out tx,$(NBF_UNIT)),)
export NBF_SDC_SCOPE = unit
else
export NBF_SDC_SCOPE = block
endif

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
# At the platform's density the cells crowd the macro pins, and global routing
# overflowed on Metal2 and Metal3 there at 17 % average use
export PLACE_DENSITY = 0.40
# After detailed routing the clock reaches the macros later than global
# routing estimated, and macro data and address pins missed hold after
# routing by up to 0.21 ns with the default margin and by up to 0.08 ns with
# a margin of 0.5 ns, which nothing repairs after routing. The margin of this
# unit covers that shift.
export HOLD_SLACK_MARGIN = 0.7
# At 0.40 placement still reached a weighted congestion of 1.77 next to the
# macros, which the automatic macro placer had put inside the core with pins
# on their lower edges only (all on Metal2). syn/tf_macros.tcl puts
# them in a row along the top and the bottom edge with every pin edge facing
# the logic between the rows and a channel between neighbours. A row is two
# 784 um boundary memories and two 237 um code memories, so the core is 2,200
# um wide, and 900 um high leaves about 200 um between the code memories. The
# I/O pins go on the left and right edges beside the rows.
export DIE_AREA  = 0 0 2250 950
export CORE_AREA = 25 25 2225 925
export MACRO_PLACEMENT_TCL = $(NBF_ROOT)/syn/tf_macros.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* \
  -exclude left:0-170 -exclude left:780-950 -exclude right:0-170 -exclude right:780-950
else ifeq ($(NBF_UNIT),flow_corr)
# The four macros of one beam (512 x 64, 784 x 191 um, every signal pin on the
# lower edge) go in a row of two along the top edge and two along the bottom
# edge with their pins facing the logic between the rows, as in the table
# fetch (syn/corr_macros.tcl). The 446,000 um2 of cells after synthesis fill
# the 700 um band between the rows to about 38 %. The I/O pins go on the left
# and right edges beside the band.
export DIE_AREA  = 0 0 1750 1150
export CORE_AREA = 25 25 1725 1125
export MACRO_PLACEMENT_TCL = $(NBF_ROOT)/syn/corr_macros.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* \
  -exclude left:0-230 -exclude left:920-1150 -exclude right:0-230 -exclude right:920-1150
else
export CORE_UTILIZATION = 40
endif

ifeq ($(NBF_UNIT),interp)
# The interpolator has 1,606 ports, 896 of them the coefficient bank, and each
# coefficient bit feeds the select of both engines. At the default spacing of
# two tracks the pin placer packs the coefficient pins at full density into
# 450 um of the left edge and 400 um of the top edge beside the engines, 104
# to 119 pins per 100 um (every slot), with an input buffer for each, so 1,792
# coefficient wires and their buffers crowd one corner of the die. Detailed
# routing did not finish in two runs with that placement (30,524 violations
# after its first iteration). Four tracks spread the pins along twice the
# edge. The die keeps its size: its 4,236 um of edge hold about 2,400 pins at
# that spacing.
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks
# At 40 % utilization and the platform's density of 0.65 the first iteration
# of detailed routing left 30,524 violations and ran for over 30 minutes, with
# the coefficient wires crossing the engines on four routing layers. A larger
# core with the cells spread gives those wires room.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
endif

ifeq ($(NBF_UNIT),regs)
# The register file has 1,307 ports, 896 of them the coefficient bank. At 40 %
# utilization and pins two tracks apart, global routing used 16 % of the
# resources with no overflow, but detailed routing kept about 10,800 Metal2
# shorts and spacing violations after two iterations. The pins and the cells
# are spread as in the interpolator.
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
endif

ifeq ($(NBF_UNIT),line_ctrl)
# The queue entries are compared and selected in every cycle, and at 40 %
# utilization and a density of 0.65 detailed routing still had about 48,000
# violations after its first iteration. The cells are spread as in the
# interpolator.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
endif

ifneq ($(filter tx table_fetch,$(NBF_UNIT)),)
# Hold repair pads the port-fed registers, and in the transmit block and the
# table fetch it put delay cells on paths that also carry setup-critical logic
# (m_axi_rdata_i into the descriptor check, start_i into the address), until
# their setup slack was zero or less, and the transmit block lost another
# 0.08 ns in detailed routing. Repair keeps 0.3 ns of setup slack instead.
export SETUP_SLACK_MARGIN = 0.3
endif

export PRE_CTS_TCL           = $(NBF_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(NBF_ROOT)/syn/pnr_repair.tcl
export POST_FINAL_REPORT_TCL = $(NBF_ROOT)/syn/pnr_signoff.tcl
