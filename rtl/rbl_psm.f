// Rubellite-PSM sources, package and wrappers first
rbl_psm_pkg.sv
rbl_psm_sync_bit.sv
rbl_psm_sync_gray.sv
rbl_psm_handshake.sv
rbl_psm_ram_1r1w.sv
rbl_psm_wake_detect.sv
rbl_psm_engine.sv
rbl_psm_sequencer.sv
rbl_psm_negotiation.sv
rbl_psm_timebase_core.sv
rbl_psm_timebase_main.sv
rbl_psm_timebase.sv
rbl_psm_serial_mult.sv
rbl_psm_serial_div.sv
rbl_psm_estimator.sv
rbl_psm_grant_sched.sv
rbl_psm_regs.sv
rbl_psm.sv
