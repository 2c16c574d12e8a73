# Layout units

# Units in the order of the layout run, each laid out for both variants
PNR_UNITS := csl_l2_port csl_ctl csl_drain csl_mshr csl_dtlb csl_dbank csl_agu csl_amo \
  csl_pred csl_stb2 csl_lq
PNR_VARIANTS := a b

# The predictors, STB2 and the LQ run at the reduced queues and tables of
# CSL_CFG_LAYOUT, because at full size each is several times the size that
# the flow finishes in reasonable time. Their runs are named *_reduced.
PNR_DEFINES_csl_pred := CSL_CFG_LAYOUT
PNR_DEFINES_csl_stb2 := CSL_CFG_LAYOUT
PNR_DEFINES_csl_lq := CSL_CFG_LAYOUT
