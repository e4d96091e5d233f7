// Mount autocalibration checker binding

// Drop the record rule, because the testbench holds records back across the next fus_done
bind hem_cal hem_cal_chk #(
    .REC_TAKEN_BEFORE_NEXT_STEP(1'b0)
) u_hem_cal_chk (.*);
