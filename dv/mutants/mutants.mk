# Mutation testing, included by the Makefile

# Units whose own tests pass; only their rows of the mutant table run. A test
# that passed in make test on the same sources is not run again on a clean copy.
MUTANT_UNITS ?= engine wake_detect sequencer negotiation timebase_core timebase_main timebase \
	estimator grant_sched regs

# The same for the allocation engine's table, run after the controller's
DBA_MUTANT_UNITS ?= frame tables report pass layout map_out onu regs

.PHONY: mutants

# An empty list, or none, leaves that block's rows out
mutants:
	@status=0; \
	$(if $(filter-out none,$(MUTANT_UNITS)),SIM_COMPILE='$(SIM_COMPILE)' SIM_RUN='$(SIM_RUN)' \
	  python3 dv/mutants/run_mutants.py --units '$(MUTANT_UNITS)' --jobs $(JOBS) \
	  --out $(OUT)/mutants --clean-logs $(OUT)/test-$(SIM) $(MUTANT_ARGS) || status=1;) \
	$(if $(filter-out none,$(DBA_MUTANT_UNITS)),echo "allocation engine"; \
	SIM_COMPILE='$(DBA_SIM_COMPILE)' SIM_RUN='$(DBA_SIM_RUN)' \
	  python3 dv/mutants/run_mutants.py --block dba --table dv/mutants/dba_mutants.tsv \
	  --units '$(DBA_MUTANT_UNITS)' --jobs $(JOBS) --out $(OUT)/mutants/dba \
	  --clean-logs $(OUT)/test-dba-$(SIM) $(DBA_MUTANT_ARGS) || status=1;) \
	exit $$status
