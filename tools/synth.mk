# Synthesis at the slow corner

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/mz_top.sdc
SYNTH_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref

# Standard cells first, since the first library sets the units
SYNTH_LIBS = $(SYNTH_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(SYNTH_KIT)/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
SYNTH_LEFS = $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# Cells that the layout flow of the PDK does not take
SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# $(1) build name, whose parameters are PARAMS_$(1)
SYNTH_RUN = tools/synth.sh $(SYNTH_DIR)/$(1) -top $(TOP) -filelist $(RTL_F) -sdc $(SYNTH_SDC) \
  $(foreach f,$(SYNTH_LIBS),-lib $(f)) $(foreach f,$(SYNTH_LEFS),-lef $(f)) \
  $(foreach c,$(SYNTH_DONT_USE),-dont_use $(c)) $(foreach p,$(PARAMS_$(1)),-param $(p)) -threads $(JOBS)

.PHONY: synth synth-full synth-reduced synth-unit

# The full design, and the one-pair build for layout
synth: synth-full

synth-full synth-reduced: synth-%:
	@[ -n "$(PDK_ROOT)" ] || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@echo "synth: $* build ($(PARAMS_$*))"
	$(call SYNTH_RUN,$*)

# One unit on its own, built whole with its default parameters, such as
# make synth-unit UNIT=mz_ec
synth-unit:
	@[ -n "$(PDK_ROOT)" ] || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@[ -n "$(UNIT)" ] || { echo "synth: UNIT is not set"; exit 1; }
	@echo "synth: unit $(UNIT)"
	tools/synth.sh $(SYNTH_DIR)/$(UNIT) -top $(UNIT) -filelist $(RTL_F) -sdc $(SYNTH_SDC) \
	  $(foreach f,$(SYNTH_LIBS),-lib $(f)) $(foreach f,$(SYNTH_LEFS),-lef $(f)) \
	  $(foreach c,$(SYNTH_DONT_USE),-dont_use $(c)) -threads $(JOBS)
