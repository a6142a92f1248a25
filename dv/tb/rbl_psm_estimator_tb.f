rbl_psm_drift_pkg.sv
rbl_psm_cover_estimator.sv
rbl_psm_estimator_tb.sv
