# simulation: Poppy with cocotb through its VPI library
# synthesis-tool lint: gatesyn

SIMULATOR := poppy
SYNTH_LINT := gatesyn

# poppy stamps its messages in the global precision, so every file is forced
# to 1ns/1ps and sim_results.py reads the stamps as ps
SIM_FLAGS := --timescale-override 1ns/1ps

.PHONY: check-vendor-tools
check-tools: check-vendor-tools
check-vendor-tools:
	@for tool in $(SIMULATOR) $(SYNTH_LINT); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done

# one cocotb bench
$(addprefix sim-,$(RUN_BENCHES)): sim-%: | $(VENV_STAMP)
	@rm -rf $(SIM_DIR)/$* && mkdir -p $(SIM_DIR)/$*
	@ln -s $(ROOT)/rtl $(SIM_DIR)/$*/rtl
	@ln -s $(ROOT)/dv $(SIM_DIR)/$*/dv
	@cd $(SIM_DIR)/$* && $(cocotb_paths) && \
	  vpi=$$($(VENV_BIN)/cocotb-config --lib-name-path vpi icarus) && \
	  env $(call cocotb_env,$*) \
	    timeout -k 30 $(or $($*_TIMEOUT),$(BENCH_TIMEOUT)) \
	    $(SIMULATOR) sim \
	      $(SIM_FLAGS) \
	      --top $($*_TOP) \
	      --seed $($*_SEED) \
	      +incdir+$(RTL_INCDIR) \
	      $(addprefix -G,$($*_PARAMS)) \
	      $(addprefix -D,$($*_DEFINES)) \
	      $(if $(filter 1,$($*_RANDOM_INIT)),--two-state=random:$($*_SEED) --two-state-module $($*_TOP)) \
	      $(call source_args,$($*_FILES) $(SVA_FILES)) \
	      -vpi "$$vpi" \
	      > sim.log 2>&1; \
	  echo $$? > sim.status; \
	  echo "$*: simulator exit $$(cat sim.status)"
	@$(VENV_BIN)/python $(ROOT)/tools/sim_results.py $(SIM_DIR)/$*

# synthesis-tool lint of one shipped build
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $*: $(SYNTH_LINT) lint"
	@$(SYNTH_LINT) lint \
	  --top $(RTL_TOP) \
	  --rules chip \
	  --no-latches \
	  $(addprefix -G ,$($*_PARAMS)) \
	  -f $($*_FILES) \
	  > $(BUILD_DIR)/elab/$*.log 2>&1; \
	status=$$?; \
	cat $(BUILD_DIR)/elab/$*.log; \
	if [ $$status -ne 0 ]; then echo "elab $*: FAILED (exit $$status)"; exit 1; fi; \
	if grep -q -E '^(Warning|ERROR)' $(BUILD_DIR)/elab/$*.log; then echo "elab $*: FAILED (findings above)"; exit 1; fi; \
	echo "elab $*: clean"
