// Hronov-EME synthesizable sources
+incdir+rtl/include
rtl/hem_rst_sync.v
rtl/hem_fifo.v
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_ram_sp.v
rtl/hem_recip.v
rtl/hem_regs_readout.v
rtl/hem_regs_word.v
rtl/hem_regs_count.v
rtl/hem_regs_kf.v
rtl/hem_regs_cal.v
rtl/hem_regs_gnd.v
rtl/hem_regs_frame.v
rtl/hem_regs_sensor.v
rtl/hem_regs.v
rtl/hem_frame_ctrl.v
rtl/hem_dma_burst.v
rtl/hem_dma_rd.v
rtl/hem_dma_wr.v
rtl/hem_dma.v
rtl/hem_ingest.v
rtl/hem_cordic.v
rtl/hem_mount.v
rtl/hem_dcu.v
rtl/hem_store_half.v
rtl/hem_store.v
rtl/hem_sampler_slot.v
rtl/hem_sampler.v
rtl/hem_solver_front.v
rtl/hem_solver_cramer.v
rtl/hem_solver_det.v
rtl/hem_solver_div.v
rtl/hem_solver.v
rtl/hem_residual.v
rtl/hem_scorer.v
rtl/hem_hypctl.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
rtl/hem_refiner_div.v
rtl/hem_refiner_sum.v
rtl/hem_refiner_lane.v
rtl/hem_refiner_solve.v
rtl/hem_refiner.v
rtl/hem_fusion_store.v
rtl/hem_fusion_monitor.v
rtl/hem_fusion_pairs.v
rtl/hem_fusion_ref.v
rtl/hem_fusion_depend.v
rtl/hem_fusion_program.v
rtl/hem_fusion_engine.v
rtl/hem_fusion_seq.v
rtl/hem_fusion.v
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
rtl/hem_cal_operands.v
rtl/hem_cal_engine.v
rtl/hem_cal_state.v
rtl/hem_cal.v
rtl/hem_ground_lane.v
rtl/hem_ground_sums.v
rtl/hem_ground_pass.v
rtl/hem_ground_state.v
rtl/hem_ground_out.v
rtl/hem_ground.v
rtl/hem_labeler_ground.v
rtl/hem_labeler.v
rtl/hem_top.v
rtl/hem_regs_status.v
