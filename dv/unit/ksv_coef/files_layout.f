-f dv/unit/ksv_coef/files.f
syn/layout/ksv_layout_pkg.sv
syn/layout/ksv_coef_pnr.sv
