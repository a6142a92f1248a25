rbl_psm_drift_pkg.sv
rbl_psm_sleep_osc.sv
rbl_psm_timebase_core_tb.sv
