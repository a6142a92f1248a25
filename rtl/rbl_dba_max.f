// Maximum build
-F rbl_dba.f
-GNUM_ALLOC=1024
-GNUM_ONU=256
-GMAP_RECORDS=512
