include tools/tools.mk

BUILD := build
JOBS := $(shell nproc)
TOP := chl_lsq
RTL_LIST := rtl/chl_lsq.f
RAM_MACROS := fakeregfile_128x64
RAM_MODELS := $(addprefix dv/ram/,$(addsuffix .v,$(RAM_MACROS)))

VERILATOR := verilator
SLANG := slang
FORMATTER := verible-verilog-format
FORMAL_TOOLS := sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla boolector btormc
OPEN_TOOLS := $(VERILATOR) verilator_coverage $(SLANG) $(FORMATTER) $(FORMAL_TOOLS) shuf timeout xargs perl

# shipped builds
LINT_BUILDS := mdp1_coal1 mdp1_coal0 mdp0_coal1 mdp0_coal0 reduced l1d_full l1d_small
PARAMS_mdp1_coal1 := MDP_EN=1 SB_COALESCE=1
PARAMS_mdp1_coal0 := MDP_EN=1 SB_COALESCE=0
PARAMS_mdp0_coal1 := MDP_EN=0 SB_COALESCE=1
PARAMS_mdp0_coal0 := MDP_EN=0 SB_COALESCE=0
PARAMS_reduced := LQ_ENTRIES=16 SQ_ENTRIES=8 SB_ENTRIES=4 MDP_ENTRIES=64
PARAMS_l1d_full :=
PARAMS_l1d_small := L1D_SETS=4 L1D_WAYS=2 L1D_MSHRS=4 L1D_WB_ENTRIES=1

# the cache's builds, every other build is of the LSQ
L1D_TOP := chl_l1d
L1D_LIST := rtl/chl_l1d.f
TOP_l1d_full := $(L1D_TOP)
TOP_l1d_small := $(L1D_TOP)
LIST_l1d_full := $(L1D_LIST)
LIST_l1d_small := $(L1D_LIST)

# compiler cache for the simulator builds, shared by the tests and the mutants
export CCACHE_DIR := $(abspath $(BUILD))/ccache

# wall-time limit of one proof task, in seconds
FORMAL_TIMEOUT := 1200

# sim for the simulator named in tools/, which compiles a faulty copy in seconds, or verilator
MUTANT_SIM := sim

TEST_SUITES := \
	--suite dv/tb.f tb chl_lsq dv/tests/tests.txt \
	--suite dv/unit/sq/sq.f tb_sq chl_sq dv/unit/sq/tests.txt \
	--suite dv/unit/atomic/atomic.f tb_atomic chl_atomic dv/unit/atomic/tests.txt \
	--suite dv/cache/cache.f tb_cache chl_l1d dv/cache/tests.txt

.PHONY: all lint format test coverage elab model mutants formal tools clean $(addprefix lint-,$(LINT_BUILDS))

all: lint test elab

tools:
	@for tool in $(TEAM_TOOLS) $(OPEN_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH" >&2; exit 1; }; \
	done

lint: $(addprefix lint-,$(LINT_BUILDS)) format

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@echo "lint $*"
	$(VERILATOR) --lint-only -Wall --top-module $(or $(TOP_$*),$(TOP)) --Mdir $(BUILD)/lint/$* \
	  rtl/lint/verilator.vlt -F $(or $(LIST_$*),$(RTL_LIST)) $(RAM_MODELS) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) --quiet -Wextra -Werror --top $(or $(TOP_$*),$(TOP)) -F $(or $(LIST_$*),$(RTL_LIST)) $(RAM_MODELS) \
	  -F rtl/lint/slang.f $(addprefix -G ,$(PARAMS_$*))

format:
	@status=0; for file in rtl/*.v rtl/include/*.vh; do \
	  $(FORMATTER) --verify $$file || status=1; \
	done; exit $$status

# each Verilator run writes its coverage file, which make coverage merges; --no-coverage leaves them out
TEST_COVERAGE :=

test:
	dv/run_tests.sh --jobs $(JOBS) --build $(BUILD)/test $(TEST_COVERAGE) $(TEST_SUITES)

# merges the coverage files that make test left, so the lists run once
# each block is reported even when the other fails
coverage:
	@status=0; \
	dv/coverage/coverage.pl --block lsq --build $(BUILD)/test --list dv/tests/tests.txt --out $(BUILD)/coverage \
	  || status=1; \
	dv/coverage/coverage.pl --block l1d --build $(BUILD)/test --list dv/cache/tests.txt --out $(BUILD)/coverage_l1d \
	  || status=1; \
	exit $$status

elab:
	$(call elab_check,$(TOP),$(RTL_LIST),$(BUILD)/elab,$(RAM_MODELS),$(RAM_MACROS))
	$(call elab_check,$(L1D_TOP),$(L1D_LIST),$(BUILD)/elab_l1d,$(RAM_MODELS),$(RAM_MACROS))

model:
	dv/model/run.sh

formal:
	dv/formal/run.sh --jobs $(JOBS) --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT)

mutants:
	dv/mutants/run.sh --jobs $(JOBS) --build $(BUILD)/mutants --sim $(MUTANT_SIM)

clean:
	rm -rf $(BUILD)

include tools/synth.mk
include tools/pnr.mk
