# simulator
# SIM_RANDOM_STATE is a printf format taking the seed and the module that starts from random state.
SIM_NAME := poppy
SIM := poppy sim --threads 1
SIM_SEED := --seed
SIM_RANDOM_STATE := --two-state=random:%s --two-state-module %s
SIM_ERROR := ^ERROR:
export SIM_NAME SIM SIM_SEED SIM_RANDOM_STATE SIM_ERROR

# many runs of one testbench, rows with the same build options sharing one compile
# SIM_BATCH_OPTIONS is a printf format taking the row file, the output folder, the parallel runs and
# the time limits of a run and of a compile in seconds. SIM_BATCH_LOGS takes the row number twice.
SIM_BATCH := poppy batch --plain --threads 1
SIM_BATCH_OPTIONS := --lanes %s --out %s -j %s --timeout %s --compile-timeout %s
SIM_BATCH_LOGS := rows/%s/stdout rows/%s/stderr
SIM_BATCH_RECORDS := records.txt
SIM_BATCH_EXIT := V EXIT status=
SIM_BATCH_TIMEOUT := V NONE timeout
export SIM_BATCH SIM_BATCH_OPTIONS SIM_BATCH_LOGS SIM_BATCH_RECORDS SIM_BATCH_EXIT SIM_BATCH_TIMEOUT

# elaboration check
# Arguments: top, file list, folder, macro models, macro names; the macros stay black boxes.
# The run record tells how the run ended, so a crash or a refused option cannot read as a pass.
ELAB := gatesyn
ELAB_RULES := --rules chip --no-latches

define elab_check
mkdir -p $(3)
rm -f $(3)/record.json
$(ELAB) --run-record $(3)/record.json lint --top $(1) $(ELAB_RULES) $(addprefix --blackbox ,$(5)) \
  -F $(2) $(4) > $(3)/elab.log 2>&1 || true
cat $(3)/elab.log
grep -q '"end": "pass"' $(3)/record.json
grep -q '"errors": 0,' $(3)/record.json
! grep -q '^ERROR' $(3)/elab.log
endef

TEAM_TOOLS := poppy gatesyn
