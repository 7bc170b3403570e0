# layout of the reduced build under OpenROAD-flow-scripts, with laypnr in place of openroad
PNR_EXE = $(shell command -v laypnr)
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/pnr/config.mk
PNR_PARAMS = LQ_ENTRIES=16 SQ_ENTRIES=8 SB_ENTRIES=4 MDP_ENTRIES=1024
PNR_FLOW = $(abspath $(PNR_DIR)/flow)
PNR_RESULTS = $(PNR_FLOW)/results/asap7/chl_lsq_reduced/base
PNR_NETLIST = $(abspath $(PNR_DIR)/synth/$(TOP).v)

# equivalence of the routed netlist
EQ = eqcheck
EQ_DIR = $(PNR_DIR)/equivalence
EQ_WALL = 3600

# gate-level smoke test of the synthesized netlist
GATE_DIR = $(PNR_DIR)/gates
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TEST = smoke
GATE_SEED = 1

.PHONY: pnr pnr-synth pnr-layout pnr-report pnr-equivalence pnr-gates

# every check runs, and the target fails at the end if one of them did
pnr:
	$(MAKE) --no-print-directory pnr-synth
	@status=0; \
	$(MAKE) --no-print-directory pnr-gates || status=1; \
	if $(MAKE) --no-print-directory pnr-layout; then \
	  $(MAKE) --no-print-directory pnr-equivalence || status=1; \
	else status=1; fi; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-synth:
	$(MAKE) --no-print-directory synth SYNTH_DIR=$(PNR_DIR)/synth SYNTH_STAGES=$(PNR_DIR)/synth/stages \
	  SYNTH_PARAMS="$(PNR_PARAMS)"

pnr-layout:
	@test -n "$(PNR_EXE)" || { echo "laypnr is not on PATH" >&2; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "no netlist, run make pnr-synth" >&2; exit 1; }
	rm -rf $(PNR_FLOW)
	mkdir -p $(PNR_FLOW)
	cd $(PNR_FLOW) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(JOBS) \
	  > $(abspath $(PNR_DIR))/flow.log 2>&1 || { tail -n 30 $(abspath $(PNR_DIR))/flow.log; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.v

pnr-report:
	syn/pnr/report.sh $(PNR_FLOW) chl_lsq_reduced

# the checker refuses inputs in its own folder and paths through links, so the inputs lie one folder below
pnr-equivalence:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "no routed netlist, run make pnr-layout" >&2; exit 1; }
	@test -f $(PNR_DIR)/synth/reference.v || { echo "no reference, run make pnr-synth" >&2; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	cp $(PNR_DIR)/synth/reference.v $(PNR_DIR)/synth/reference.v.boxes $(EQ_DIR)/in/
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/routed.v
	cp -r $(PNR_DIR)/synth/stages $(EQ_DIR)/in/stages
	for lib in $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib* \
	    $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,$(addsuffix .lib,$(RAM_MACROS))); do \
	  case $$lib in *.gz) gzip -dc $$lib > $(EQ_DIR)/in/$$(basename $$lib .gz) ;; *) cp $$lib $(EQ_DIR)/in/ ;; esac; \
	done
	tools/equivalence_job.sh $(TOP) $(EQ_DIR)/in $(EQ_WALL) $(JOBS) > $(EQ_DIR)/job.yaml
	cd $$(realpath $(EQ_DIR)) && $(EQ) --config job.yaml > check.log 2>&1; status=$$?; \
	  tail -n 20 check.log; echo "equivalence exit $$status"; exit $$status

# netlist from unknown state, kit cell models without timing, the macro model from dv/ram
pnr-gates:
	@test -f $(PNR_NETLIST) || { echo "no netlist, run make pnr-synth" >&2; exit 1; }
	rm -rf $(GATE_DIR)
	mkdir -p $(GATE_DIR)
	{ echo "-F $(abspath dv/tb_gate.f)"; echo $(PNR_NETLIST); \
	  ls $(GATE_CELLS)/*_RVT_*.v; echo $(GATE_CELLS)/empty.v; } > $(GATE_DIR)/files.f
	cd $(GATE_DIR) && $(SIM) $(SIM_SEED) $(GATE_SEED) -nospecify -f files.f --top tb \
	  +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) > run.log 2>&1; status=$$?; \
	  grep -E 'TEST |^ERROR|control outputs' run.log; \
	  test $$status -eq 0 && grep -qx 'TEST PASSED $(GATE_TEST)' run.log && ! grep -q 'TEST FAILED' run.log && \
	  ! grep -qE '$(SIM_ERROR)' run.log && grep -qE '^control outputs checked in [1-9][0-9]* cycles' run.log
