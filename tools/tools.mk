# Tool commands for synthesis, simulation and equivalence

POPPY ?= poppy
SIMS ?= poppy verilator
GATESYN ?= gatesyn
TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Structural lint of the whole design: no latch, loop, undriven or multiply driven net
.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: reading amq_eq"
	$(GATESYN) lint --top amq_eq --rules chip --no-latches -f $(RTL_F) > $(BUILD)/elab/lint.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/elab/lint.log; \
	  if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; echo "elab: passed"
	@echo "elab: reading amq_t1l"
	$(GATESYN) lint --top amq_t1l --rules chip --no-latches -f $(T1L_RTL_F) > $(BUILD)/elab/lint_t1l.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/elab/lint_t1l.log; \
	  if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; echo "elab: passed"

# Simulation of the test list in both simulators
.PHONY: test
test:
	@bash $(TOOLS_DIR)/run_tests.sh $(SUITES) $(BUILD)/sim $(SIMS)

# Seed sweeps of the T1L 1,000 m figures, in Poppy only, because the Verilator runs would take
# hours and add no coverage
.PHONY: sweep
sweep:
	@bash $(TOOLS_DIR)/run_tests.sh dv/tests/sweep_suites.txt $(BUILD)/sweep poppy

# Planted one-line faults of both blocks, each run against its test in the simulator
.PHONY: mutants
mutants:
	@status=0; \
	  python3 dv/mutants/mutants.py --block eq --build $(BUILD) --simulator poppy || status=1; \
	  python3 dv/mutants/mutants.py --block t1l --build $(BUILD) --simulator poppy || status=1; \
	  if [ $$status -ne 0 ]; then echo "mutants: FAILED"; fi; exit $$status

include $(TOOLS_DIR)/synth.mk
include $(TOOLS_DIR)/pnr.mk
