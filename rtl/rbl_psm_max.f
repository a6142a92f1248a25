// Maximum build: every parameter at its high end
// DOMAIN_KIND is DOMAIN_KIND_MAX of the package, quoted for the list readers
-F rbl_psm.f
-GGRANT_DEPTH=32
-GNUM_CLASSES=16
-GNUM_DOMAINS=8
-GFRAC_WIDTH=32
"-GDOMAIN_KIND=24'h91b440"
