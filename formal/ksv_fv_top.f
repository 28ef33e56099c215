formal/ksv_fv_gather_check.sv
formal/ksv_fv_acc_check.sv
formal/ksv_fv_out_check.sv
dv/top/ksv_fv_bind.sv
