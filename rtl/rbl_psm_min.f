// Minimum build: every parameter at its low end
// DOMAIN_KIND is DOMAIN_KIND_MIN of the package, quoted for the list readers
-F rbl_psm.f
-GGRANT_DEPTH=8
-GNUM_CLASSES=4
-GNUM_DOMAINS=4
-GFRAC_WIDTH=24
"-GDOMAIN_KIND=24'h9248c8"
