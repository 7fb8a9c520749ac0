# Musanze-EC layout settings

# The caller gives the block (PNR_TOP), its netlist (PNR_NETLIST) and whether
# it holds SRAM macros (PNR_MACROS=1)
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM = RM_IHPSG13_2P_64x32_c2

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/mz_pnr.sdc

# Corners
export CORNERS = slow fast

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60

# Timing repair
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 0.05
export HOLD_SLACK_MARGIN = 0.2

# Report the slack of each corner, the unrouted nets and the router's faults
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/mz_pnr_report.tcl

# SRAM macros and their power grid
ifeq ($(PNR_MACROS),1)
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export PDN_TCL = $(SYN_DIR)/mz_pdn.tcl
export MACRO_PLACE_HALO = 20 20
endif
