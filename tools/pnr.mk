# Layout, equivalence and gate-level simulation

PNR_DIR := $(BUILD)/pnr
NUM_CORES ?= 4

# Blocks under about 40,000 cells each: the units of one pair, the control
# unit for one pair and the echo canceller on two lanes
PNR_BLOCKS ?= dac_fifo adc_fifo nlms tx shp ctl tcs ec rx
PNR_TOP_dac_fifo := mz_dac_fifo
PNR_TOP_adc_fifo := mz_adc_fifo
PNR_TOP_nlms := mz_nlms
PNR_TOP_tx := mz_tx
PNR_TOP_shp := mz_shp
PNR_TOP_ctl := mz_ctl
PNR_PARAMS_ctl := NUM_PAIRS=1
PNR_TOP_tcs := mz_tcs
PNR_TOP_ec := mz_ec
PNR_PARAMS_ec := LANES=2
PNR_MACROS_ec := 1
PNR_TOP_rx := mz_rx

.PHONY: pnr

# Synthesis, layout, proof and report check of each block
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@cat $(foreach b,$(PNR_BLOCKS),$(PNR_DIR)/$(b)/summary.txt) > $(PNR_DIR)/summary.txt
	@echo "pnr: $(words $(PNR_BLOCKS)) blocks passed, summary in $(PNR_DIR)/summary.txt"

pnr-%:
	NUM_CORES=$(NUM_CORES) tools/pnr.sh $(PNR_DIR)/$* $* $(PNR_TOP_$*) $(or $(PNR_MACROS_$*),0) $(PNR_PARAMS_$*)

# Gate-level runs of the full build from unknown state: the reset check, then
# top-level tests as NAME.SEED. The testbench is built for four pairs and reads
# the ports of the pair's units, so those modules are kept with their ports.
GLS_PAIRS := 4
GLS_PARAMS := NUM_PAIRS=$(GLS_PAIRS) LANES=16
GLS_KEEP := mz_pair mz_tx mz_shp mz_ec mz_nlms mz_rx mz_tcs
GLS_TESTS ?= tx_underrun.1 ec_counters.1

.PHONY: gls

gls:
	NUM_CORES=$(NUM_CORES) GLS_KEEP="$(GLS_KEEP)" GLS_TESTS="$(GLS_TESTS)" \
	  tools/gls.sh $(BUILD)/gls $(GLS_PAIRS) $(GLS_PARAMS)
