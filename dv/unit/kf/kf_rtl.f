+incdir+rtl/include
-f rtl/hem_macros.f
rtl/hem_fifo.v
rtl/hem_add_cs.v
rtl/hem_ram_sp.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
rtl/hem_float_regfile.v
rtl/hem_float_scoreboard.v
rtl/hem_float_engine.v
rtl/hem_kf_words.v
rtl/hem_kf_operands.v
rtl/hem_kf_engine.v
rtl/hem_kf_in.v
rtl/hem_kf_ring.v
rtl/hem_kf_queue.v
rtl/hem_kf_out.v
rtl/hem_kf_timeout.v
rtl/hem_kf_rec.v
rtl/hem_kf_seq.v
rtl/hem_kf.v
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_ldl_chk.sv
dv/checkers/hem_kf_inv.sv
dv/checkers/hem_kf_chk.sv
dv/checkers/hem_kf_engine_chk.sv
dv/checkers/hem_cover_kf_program.sv
dv/checkers/hem_cover_kf.sv
