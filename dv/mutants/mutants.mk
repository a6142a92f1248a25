# Mutation testing, included by the Makefile

# Units whose own tests pass; only their rows of the mutant table run. A test
# that passed in make test on the same sources is not run again on a clean copy.
MUTANT_UNITS ?= engine wake_detect sequencer negotiation timebase_core timebase_main timebase \
	estimator grant_sched regs

.PHONY: mutants

mutants:
	@SIM_COMPILE='$(SIM_COMPILE)' SIM_RUN='$(SIM_RUN)' \
	  python3 dv/mutants/run_mutants.py --units '$(MUTANT_UNITS)' --jobs $(JOBS) \
	  --out $(OUT)/mutants --clean-logs $(OUT)/test-$(SIM) $(MUTANT_ARGS)
