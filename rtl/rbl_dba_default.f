// Default build
-F rbl_dba.f
-GNUM_ALLOC=256
-GNUM_ONU=64
-GMAP_RECORDS=256
