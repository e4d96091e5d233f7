+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
rtl/hem_fusion_store.v
rtl/hem_fusion_program.v
rtl/hem_fusion_engine.v
rtl/hem_fusion_monitor.v
rtl/hem_fusion_pairs.v
rtl/hem_fusion_ref.v
rtl/hem_fusion_depend.v
rtl/hem_fusion_seq.v
rtl/hem_fusion.v
dv/checkers/hem_ldl_chk.sv
dv/checkers/hem_fusion_chk.sv
dv/checkers/hem_fusion_engine_chk.sv
dv/checkers/hem_cover_fusion.sv
dv/unit/fusion/hem_fusion_tb.sv
