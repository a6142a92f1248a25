+incdir+../tb
+define+RBL_PSM_NETLIST
../tb/rbl_psm_drift_pkg.sv
../tb/rbl_psm_sleep_osc.sv
../tb/rbl_psm_pmu_model.sv
../tb/rbl_psm_olt_model.sv
../tb/rbl_psm_framer_model.sv
../tb/rbl_psm_apb_master.sv
../tb/rbl_psm_grant_source.sv
../tb/rbl_psm_tb.sv
