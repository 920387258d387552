# synthesis: gatesyn on the ASAP7 slow corner

SYNTHESIZER := gatesyn
SYNTH_BUILD := default
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_SDC := syn/evr_top.sdc
SYNTH_THREADS ?= 4

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# the platform's own list: fractional drive strengths, scan flops and clock gates
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# a missing or empty report fails the target
SYNTH_REPORTS := results area cells cells_flat endpoints failing failing_paths paths estimate \
  design_rules self_check path_in_out path_in_reg path_reg_out path_reg_reg path_err_valid
SYNTH_FIGURES := cells flops area_um2 wns_ps tns_ps failing_endpoints

# units that hold TMR registers
TMR_UNITS := u_prot u_phmgr u_ref u_regs

# units that must keep their flops in the netlist, by build
minimal_SYNTH_UNITS := evr_regs evr_adc_if evr_ref evr_pid evr_bal evr_phmgr evr_prot evr_dpwm \
  evr_tlm
default_SYNTH_UNITS := $(minimal_SYNTH_UNITS) evr_rpr evr_tre

.PHONY: synth synth-netlist synth-tmr

synth: synth-tmr

synth-netlist:
	@command -v $(SYNTHESIZER) > /dev/null || { echo "error: $(SYNTHESIZER) not found on PATH"; exit 1; }
	@for lib in $(SYNTH_LIBS); do \
	  [ -f $$lib ] || { echo "error: Liberty file $$lib not found"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@find $(SYNTH_DIR) -maxdepth 1 -type f -delete
	@echo "synth $(SYNTH_BUILD): $(SYNTHESIZER), slow corner, log in $(SYNTH_DIR)/synth.log"
	@SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  $(SYNTHESIZER) --run-record $(SYNTH_DIR)/run.json \
	  tools/synth.tcl $(RTL_TOP) $($(SYNTH_BUILD)_FILES) $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_THREADS) \
	  $($(SYNTH_BUILD)_PARAMS) \
	  > $(SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	grep -E '^(Error|Warning)' $(SYNTH_DIR)/synth.log; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/synth.log; echo "synth: FAILED (exit $$status)"; exit 1; fi; \
	if grep -q -E '\[SDC-[0-9]+\]' $(SYNTH_DIR)/synth.log; then echo "synth: FAILED (constraint not applied)"; exit 1; fi
	@for report in $(SYNTH_REPORTS); do \
	  [ -s $(SYNTH_DIR)/$$report.rpt ] || { echo "synth: FAILED (report $$report.rpt missing or empty)"; exit 1; }; \
	done
	@[ -s $(SYNTH_DIR)/$(RTL_TOP).v ] || { echo "synth: FAILED (no netlist)"; exit 1; }
	@for figure in $(SYNTH_FIGURES); do \
	  grep -q -E "^$$figure -?[0-9.]+$$" $(SYNTH_DIR)/summary.txt || \
	    { echo "synth: FAILED (summary lacks $$figure)"; exit 1; }; \
	done
	@grep -q 'FLOW-040' $(SYNTH_DIR)/synth.log || { echo "synth: FAILED (no result note in the log)"; exit 1; }
	@echo "--- synth $(SYNTH_BUILD), clock $$(awk '$$1 == "set" && $$2 == "clock_period" {print $$3}' $(SYNTH_SDC)) ps"
	@sed 's/^/  /' $(SYNTH_DIR)/summary.txt
	@echo "  estimate of the layout: $$(grep -o 'the clock of .*' $(SYNTH_DIR)/synth.log | head -n 1)"
	@echo "  worst endpoints:"
	@grep '^Endpoint' $(SYNTH_DIR)/endpoints.rpt | head -n 5 | sed 's/^/    /'
	@for kind in in_out in_reg reg_out reg_reg err_valid; do \
	  printf '  worst %-9s ' "$$kind:"; \
	  awk '/^Startpoint/ {start = $$2} /^Endpoint/ {end = $$2; slack = $$4} \
	    END {sub(/,$$/, "", start); sub(/,$$/, "", end); printf "%s -> %s, slack %s\n", start, end, slack}' \
	    $(SYNTH_DIR)/path_$$kind.rpt; \
	done
	@awk '$$1 == "wns_ps" && $$2 < 0 {exit 1}' $(SYNTH_DIR)/summary.txt || { \
	  echo "  failing endpoints by unit (all in failing.rpt, paths in failing_paths.rpt):"; \
	  awk '/^Endpoint/ {split($$2, name, "."); count[name[1]]++} \
	    END {for (unit in count) printf "    %-12s %d\n", unit, count[unit]}' $(SYNTH_DIR)/failing.rpt; }
	@awk '$$1 == "wns_ps" {if ($$2 < 0) print "  setup NOT MET: worst slack " $$2 " ps"; \
	  else print "  setup met: worst slack " $$2 " ps"}' $(SYNTH_DIR)/summary.txt

# the elaborated RTL gives the expected copies, their widths and the units
synth-tmr: synth-netlist
	@slang --quiet --top $(RTL_TOP) $(addprefix -G ,$($(SYNTH_BUILD)_PARAMS)) -f $($(SYNTH_BUILD)_FILES) \
	  --ast-json $(SYNTH_DIR)/rtl_ast.json > $(SYNTH_DIR)/rtl_ast.log 2>&1 || \
	  { cat $(SYNTH_DIR)/rtl_ast.log; echo "synth: FAILED (RTL not elaborated)"; exit 1; }
	@echo "--- TMR copies, configuration storage, shadow channels and units in the netlist"
	@$(HOST_PYTHON) dv/scripts/check_tmr_netlist.py \
	  --netlist $(SYNTH_DIR)/$(RTL_TOP).v \
	  --ast $(SYNTH_DIR)/rtl_ast.json \
	  --top $(RTL_TOP) \
	  --liberty $(SYNTH_LIBS) \
	  --units $(TMR_UNITS) \
	  --present $($(SYNTH_BUILD)_SYNTH_UNITS) \
	  --report $(SYNTH_DIR)/storage.rpt || \
	  { echo "synth: FAILED (storage copies or shadow channel state merged or removed, or a unit missing)"; exit 1; }
