// Minimum build
-F rbl_dba.f
-GNUM_ALLOC=64
-GNUM_ONU=16
-GMAP_RECORDS=64
