+incdir+rtl/include
rtl/hem_hypctl.v
dv/checkers/hem_hypctl_inv.sv
dv/checkers/hem_hypctl_chk.sv
dv/unit/hypctl/hem_hypctl_tb.sv
dv/checkers/hem_cover_hypctl.sv
