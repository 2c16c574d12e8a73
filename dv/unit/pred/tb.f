rtl/csl_pkg.sv
rtl/csl_pred_bank.sv
rtl/csl_pred_nfs.sv
rtl/csl_pred_ssp.sv
rtl/csl_pred.sv
dv/unit/pred/csl_pred_model_pkg.sv
dv/unit/pred/csl_pred_tb.sv
