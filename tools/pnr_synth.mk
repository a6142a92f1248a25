# Synthesis inside the stock flow's make, so it reads the same variables as the
# layout (libraries of the slow corner, cells not to use, tie and port cells)
.PHONY: rbl-synth
rbl-synth:
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR)
	$(GATESYN) --orfs 2>&1 | tee $(LOG_DIR)/1_2_yosys.log
	cp $(RESULTS_DIR)/1_synth.sdc $(RESULTS_DIR)/1_2_yosys.sdc
