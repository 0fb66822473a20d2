rtl/rf/ksc_rf_bank.sv
rtl/rf/ksc_rf_pred.sv
rtl/rf/ksc_rf_ctrl.sv
rtl/rf/ksc_regfile.sv
