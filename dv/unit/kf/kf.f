+incdir+dv/unit/kf
-f dv/unit/kf/kf_rtl.f
dv/unit/kf/hem_kf_tb.sv
