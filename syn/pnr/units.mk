# Layout units

# Units in the order of the layout run, each laid out for both variants
PNR_UNITS := csl_l2_port csl_ctl csl_drain csl_mshr csl_dtlb csl_dbank csl_agu csl_amo \
  csl_pred csl_stb2 csl_lq
PNR_VARIANTS := a b
