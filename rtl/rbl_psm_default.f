// Default build
-F rbl_psm.f
