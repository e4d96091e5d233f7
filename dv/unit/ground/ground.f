+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_refiner_div.v
rtl/hem_ground_lane.v
rtl/hem_ground_sums.v
rtl/hem_ground_pass.v
rtl/hem_ground_state.v
rtl/hem_ground_out.v
rtl/hem_ground.v
dv/checkers/hem_ground_chk.sv
dv/checkers/hem_cover_ground.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/ground/hem_ground_tb.sv
