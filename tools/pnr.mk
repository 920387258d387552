# place and route of each unit: gatesyn, then the OpenROAD flow scripts on
# laypnr, then eqcheck of the routed netlist against the RTL

LAYOUT_TOOL := /usr/local/bin/laypnr
EQUIV_TOOL := eqcheck
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := $(ROOT)/syn/pnr/config.mk
PNR_SDC := $(ROOT)/syn/pnr/evr_unit.sdc
PNR_CORES ?= 3

# smallest first
PNR_UNITS := ref tre prot dpwm adc_if phmgr tlm bal pid rpr regs

# parameters of the default build, and the storage modules that each unit holds
PNR_PARAMS_regs := PHASES=8 HAS_RPR=1 HAS_TRE=1
PNR_PARAMS_adc_if := PHASES=8
PNR_PARAMS_phmgr := PHASES=8
PNR_PARAMS_bal := PHASES=8
PNR_PARAMS_dpwm := PHASES=8
PNR_PARAMS_prot := PHASES=8
PNR_PARAMS_tlm := PHASES=8
PNR_KEEP_regs := evr_tmr_copy evr_regs_copy
PNR_KEEP_ref := evr_tmr_copy
PNR_KEEP_rpr := evr_tmr_copy evr_rpr_chan
PNR_KEEP_tre := evr_tmr_copy
PNR_KEEP_phmgr := evr_tmr_copy
PNR_KEEP_prot := evr_tmr_copy
PNR_KEEP_pid := evr_tmr_copy
PNR_RESETS_regs := rst_n bus_rst_n

.PHONY: pnr check-pnr-tools $(addprefix pnr-,$(PNR_UNITS))

# every unit and the netlist test run, and the target fails afterwards if any of them did
pnr: check-pnr-tools
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit VENV=$(VENV) || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-netlist VENV=$(VENV) || status=1; \
	$(HOST_PYTHON) syn/pnr/summary.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

check-pnr-tools:
	@for tool in $(SYNTHESIZER) $(LAYOUT_TOOL) $(EQUIV_TOOL); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "error: no flow scripts in $(FLOW_HOME)"; exit 1; }

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@ROOT=$(ROOT) \
	  FLOW_HOME=$(FLOW_HOME) \
	  LAYOUT_TOOL=$(LAYOUT_TOOL) \
	  PNR_CONFIG=$(PNR_CONFIG) \
	  PNR_SDC=$(PNR_SDC) \
	  PNR_CORES=$(PNR_CORES) \
	  FILE_LIST=$(default_FILES) \
	  SYNTH_LIBS="$(SYNTH_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_KEEP="$(PNR_KEEP_$*)" \
	  SYNTH_RESETS="$(or $(PNR_RESETS_$*),rst_n)" \
	  tools/pnr_unit.sh evr_$* $(PNR_DIR)/evr_$* $(PNR_PARAMS_$*)

# the netlist of make synth on the simulator with the platform's cell models,
# every register starting from x
PNR_SIM_DIR := $(PNR_DIR)/netlist
PNR_CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS := $(wildcard $(PNR_CELL_MODEL_DIR)/*_RVT_*.v) $(PNR_CELL_MODEL_DIR)/empty.v
PNR_SIM_SEED := 5
PNR_SIM_TIMEOUT := 3600

.PHONY: pnr-netlist

pnr-netlist: synth-netlist | $(VENV_STAMP)
	@[ -n "$(wildcard $(PNR_CELL_MODEL_DIR)/*_SEQ_RVT_*.v)" ] || { echo "error: no cell models in $(PNR_CELL_MODEL_DIR)"; exit 1; }
	@rm -rf $(PNR_SIM_DIR)/netlist && mkdir -p $(PNR_SIM_DIR)/netlist
	@echo "netlist: $(SIMULATOR), log in $(PNR_SIM_DIR)/netlist/sim.log"
	@cd $(PNR_SIM_DIR)/netlist && \
	  vpi=$$($(VENV_BIN)/cocotb-config --lib-name-path vpi icarus) && \
	  libpython=$$($(VENV_BIN)/cocotb-config --libpython) && \
	  entry=$$($(VENV_BIN)/cocotb-config --pygpi-entry-point) && \
	  env COCOTB_TEST_MODULES=test_netlist \
	    COCOTB_TOPLEVEL=$(RTL_TOP) \
	    COCOTB_RANDOM_SEED=$(PNR_SIM_SEED) \
	    COCOTB_RESULTS_FILE=cocotb_results.xml \
	    COCOTB_ANSI_OUTPUT=0 \
	    PYGPI_PYTHON_BIN=$(VENV_BIN)/python \
	    GPI_USERS="$$libpython;$$entry" \
	    PYTHONPATH=$(ROOT)/dv/top:$(ROOT)/dv/lib:$(ROOT)/dv/model \
	    timeout -k 30 $(PNR_SIM_TIMEOUT) \
	    $(SIMULATOR) sim \
	      $(SIM_FLAGS) \
	      -nospecify \
	      --top $(RTL_TOP) \
	      --seed $(PNR_SIM_SEED) \
	      $(addprefix -v ,$(PNR_CELL_MODELS)) \
	      $(SYNTH_DIR)/$(RTL_TOP).v \
	      -vpi "$$vpi" \
	      > sim.log 2>&1; \
	  echo $$? > sim.status; \
	  echo "netlist: simulator exit $$(cat sim.status)"
	@$(VENV_BIN)/python $(ROOT)/tools/sim_results.py $(PNR_SIM_DIR)/netlist
	@$(VENV_BIN)/python dv/scripts/check_results.py --sim-dir $(PNR_SIM_DIR) --known $(KNOWN_FAILURES) \
	  --summary $(PNR_SIM_DIR)/summary.txt netlist
