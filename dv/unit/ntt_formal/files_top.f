-f dv/ntt/ntt.f
-f formal/ksv_fv_ntt.f
