SYNTH = gatesyn
SYNTH_DIR = $(BUILD)/synth
SYNTH_SDC = syn/$(TOP).sdc
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYNTH_PARAMS =
SYNTH_PATHS = worst internal search pick lq_state wake flush_request rollback commit mdp sq_in sq_out l1d_ports
SYNTH_MACROS = $(RAM_MACROS)
SYNTH_STAGES =
SYNTH_L1D_PATHS = worst internal load_ready c1 c2_data c2_miss maint l2_ready store_ready amo lsq_inputs

# every report must hold its section, so that a renamed register or a refused run cannot pass
.PHONY: synth synth-l1d

synth:
	@test -d "$(SYNTH_PLATFORM)/lib/NLDM" || { echo "no ASAP7 platform in '$(SYNTH_PLATFORM)'" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/record.json $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/reference.* $(SYNTH_STAGES)
	SYNTH_MACROS="$(SYNTH_MACROS)" SYNTH_STAGES="$(SYNTH_STAGES)" $(SYNTH) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl $(TOP) $(RTL_LIST) $(SYNTH_SDC) \
	  $(SYNTH_PLATFORM) $(SYNTH_DIR) $(JOBS) $(SYNTH_PARAMS) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -q '"end": "pass"' $(SYNTH_DIR)/record.json
	@if grep 'SDC-002' $(SYNTH_DIR)/synth.log; then echo "a constraint was not applied" >&2; exit 1; fi
	@grep -q 'FLOW-040' $(SYNTH_DIR)/synth.log
	@grep -q '^worst slack' $(SYNTH_DIR)/results.txt
	@grep -q 'Chip area' $(SYNTH_DIR)/cells.txt
	@grep -q '^Endpoint' $(SYNTH_DIR)/endpoints.txt
	@grep -qx 'latches 0' $(SYNTH_DIR)/registers.txt || { cat $(SYNTH_DIR)/registers.txt; exit 1; }
	@for path in $(SYNTH_PATHS); do \
	  grep -q 'slack (' $(SYNTH_DIR)/path_$$path.txt || { echo "path_$$path.txt holds no path" >&2; exit 1; }; \
	done
	@sed -n 's/.*\[FLOW-04[06]\] //p' $(SYNTH_DIR)/synth.log
	@grep -v '^#' $(SYNTH_DIR)/results.txt
	@cat $(SYNTH_DIR)/registers.txt
	@echo "failing endpoints $$(grep -c '^Endpoint' $(SYNTH_DIR)/failing.txt)"
	@sed -n 's/^Endpoint \([^ ]*\), .*from \(.*\)/\1 from \2/p' $(SYNTH_DIR)/failing.txt | \
	  sed 's/\[[0-9]*\]/[]/g; s/\$$[^ ]*//g' | sort | uniq -c | sort -rn
	@for path in $(SYNTH_PATHS); do \
	  awk -v name=$$path '/^Startpoint/ { start = $$2; sub(/,$$/, "", start) } /^Endpoint/ { end = $$2; sub(/,$$/, "", end) } \
	    / -> / && !/CLK -> / { depth++ } /slack \(/ { slack = $$1 } \
	    END { printf "%-9s %10s ps  %3d cells  %s to %s\n", name, slack, depth, start, end }' \
	    $(SYNTH_DIR)/path_$$path.txt; \
	done

# the cache at its default size
synth-l1d:
	$(MAKE) --no-print-directory synth TOP=$(L1D_TOP) RTL_LIST=$(L1D_LIST) SYNTH_DIR=$(BUILD)/synth_l1d \
	  SYNTH_PATHS="$(SYNTH_L1D_PATHS)"
