-f dv/unit/ksv_struct/files.f
syn/layout/ksv_struct_pnr.sv
