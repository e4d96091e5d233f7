// Bound checkers
+incdir+dv/checkers
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_dma_chk.sv
dv/checkers/hem_ingest_chk.sv
dv/checkers/hem_dcu_chk.sv
dv/checkers/hem_readside_chk.sv
dv/checkers/hem_store_chk.sv
dv/checkers/hem_sampler_chk.sv
dv/checkers/hem_solver_chk.sv
dv/checkers/hem_regs_chk.sv
dv/checkers/hem_frame_ctrl_inv.sv
dv/checkers/hem_frame_ctrl_chk.sv
dv/checkers/hem_scorer_chk.sv
dv/checkers/hem_hypctl_inv.sv
dv/checkers/hem_hypctl_chk.sv
dv/checkers/hem_labeler_chk.sv
dv/checkers/hem_refiner_chk.sv
dv/checkers/hem_ldl_chk.sv
dv/checkers/hem_fusion_chk.sv
dv/checkers/hem_fusion_engine_chk.sv
dv/checkers/hem_kf_inv.sv
dv/checkers/hem_kf_chk.sv
dv/checkers/hem_cal_chk.sv
dv/checkers/hem_cal_chk_bind.sv
dv/checkers/hem_cover_dma.sv
dv/checkers/hem_cover_fusion.sv
dv/checkers/hem_cover_hypctl.sv
dv/checkers/hem_cover_labeler.sv
dv/checkers/hem_cover_proofs.sv
dv/checkers/hem_cover_refiner.sv
dv/checkers/hem_cover_regs.sv
dv/checkers/hem_cover_sampler.sv
dv/checkers/hem_cover_solver.sv
dv/checkers/hem_cover_store.sv
dv/checkers/hem_kf_engine_chk.sv
dv/checkers/hem_cal_engine_chk.sv
dv/checkers/hem_cover_kf_program.sv
dv/checkers/hem_cover_kf.sv
dv/checkers/hem_cover_cal_program.sv
dv/checkers/hem_cover_cal.sv
dv/checkers/hem_cover_cal_clear.sv
dv/checkers/hem_cover_cal_hold.sv
dv/checkers/hem_ground_chk.sv
dv/checkers/hem_cover_ground.sv
