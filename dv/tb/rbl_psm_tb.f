+incdir+.
rbl_psm_drift_pkg.sv
rbl_psm_sleep_osc.sv
rbl_psm_pmu_model.sv
rbl_psm_olt_model.sv
rbl_psm_framer_model.sv
rbl_psm_apb_master.sv
rbl_psm_grant_source.sv
rbl_psm_cover.sv
rbl_psm_cover_estimator.sv
rbl_psm_tb.sv
