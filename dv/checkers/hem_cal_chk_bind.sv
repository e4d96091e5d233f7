// Mount autocalibration checker binding

// Keep the record rule, because the block's DMA takes every calibration record ahead of the next burst
bind hem_cal hem_cal_chk #(
    .REC_TAKEN_BEFORE_NEXT_STEP(1'b1)
) u_hem_cal_chk (.*);
