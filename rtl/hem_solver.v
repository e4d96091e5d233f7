// Minimal solver

module hem_solver (
    clk,
    rst_n,
    reg_prior_valid,
    reg_prior_speed,
    reg_prior_yaw,
    reg_mount_x,
    reg_mount_y,
    reg_envelope,
    reg_unfold_en,
    reg_alias_k,
    reg_alias_step,
    reg_vunamb,
    reg_cond_thr,
    frm_wrap_recip,
    hyp_fit_start,
    hyp_fit_stop,
    hyp_fit_sensor,
    hyp_fit_3d,
    smp_set_valid,
    smp_set_eos,
    smp_set_ordinal,
    smp_set_u,
    smp_set_doppler,
    slv_set_ready,
    slv_hyp_valid,
    slv_hyp_vel,
    slv_hyp_tag,
    slv_hyp_set_first,
    slv_hyp_eos,
    hyp_hyp_ready,
    slv_prior_vel
);

    `include "hem_params.vh"

    localparam integer VEL_W = HEM_VEL_W;
    localparam integer OUT_DEPTH = 16;
    localparam integer OUT_LEVEL_W = 4;
    localparam integer OUT_W = 1 + 1 + 1 + 1 + HEM_VEL3_W;
    localparam integer ALIAS_K_W = 2;
    localparam integer COND_W = 16;

    input wire clk;
    input wire rst_n;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
    input wire [HEM_SENSORS*HEM_MOUNT_W-1:0] reg_mount_x;
    input wire [HEM_SENSORS*HEM_MOUNT_W-1:0] reg_mount_y;
    input wire [HEM_VEL_W-1:0] reg_envelope;
    input wire reg_unfold_en;
    input wire [ALIAS_K_W-1:0] reg_alias_k;
    input wire [HEM_VU_W-1:0] reg_alias_step;
    input wire [HEM_SENSORS*HEM_VU_W-1:0] reg_vunamb;
    input wire [COND_W-1:0] reg_cond_thr;
    input wire [HEM_SENSORS*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire hyp_fit_start;
    input wire hyp_fit_stop;
    input wire [HEM_SENSOR_W-1:0] hyp_fit_sensor;
    input wire hyp_fit_3d;
    input wire smp_set_valid;
    input wire smp_set_eos;
    // Only the parity of the ordinal selects the unfolding case
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_SET_CAP_W-1:0] smp_set_ordinal;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3*HEM_U3_W-1:0] smp_set_u;
    input wire [3*HEM_DOPPLER_W-1:0] smp_set_doppler;
    output wire slv_set_ready;
    output wire slv_hyp_valid;
    output wire [HEM_VEL3_W-1:0] slv_hyp_vel;
    output wire slv_hyp_tag;
    output wire slv_hyp_set_first;
    output wire slv_hyp_eos;
    input wire hyp_hyp_ready;
    output wire [HEM_VEL3_W-1:0] slv_prior_vel;

    // Front end: prior, held set, residual lane and right-hand side
    wire                 slv_active;
    wire                 slv_gen;
    wire                 slv_3d;
    wire                 slv_clear;
    wire [    VEL_W-1:0] slv_vp_x;
    wire [    VEL_W-1:0] slv_vp_y;
    wire                 slv_row_valid;
    wire [          1:0] slv_row_op;
    wire [          2:0] slv_row_meta;
    wire [         53:0] slv_row_u;
    wire [         23:0] slv_row_b;
    wire [OUT_LEVEL_W:0] slv_out_level;
    wire                 slv_token_done;

    hem_solver_front u_front (
        .clk            (clk),
        .rst_n          (rst_n),
        .reg_prior_valid(reg_prior_valid),
        .reg_prior_speed(reg_prior_speed),
        .reg_prior_yaw  (reg_prior_yaw),
        .reg_mount_x    (reg_mount_x),
        .reg_mount_y    (reg_mount_y),
        .reg_unfold_en  (reg_unfold_en),
        .reg_alias_k    (reg_alias_k),
        .reg_alias_step (reg_alias_step),
        .reg_vunamb     (reg_vunamb),
        .frm_wrap_recip (frm_wrap_recip),
        .hyp_fit_start  (hyp_fit_start),
        .hyp_fit_stop   (hyp_fit_stop),
        .hyp_fit_sensor (hyp_fit_sensor),
        .hyp_fit_3d     (hyp_fit_3d),
        .smp_set_valid  (smp_set_valid),
        .smp_set_eos    (smp_set_eos),
        .smp_set_odd    (smp_set_ordinal[0]),
        .smp_set_u      (smp_set_u),
        .smp_set_doppler(smp_set_doppler),
        .slv_set_ready  (slv_set_ready),
        .slv_out_level  (slv_out_level),
        .slv_token_done (slv_token_done),
        .slv_active     (slv_active),
        .slv_gen        (slv_gen),
        .slv_3d         (slv_3d),
        .slv_clear      (slv_clear),
        .slv_vp_x       (slv_vp_x),
        .slv_vp_y       (slv_vp_y),
        .slv_row_valid  (slv_row_valid),
        .slv_row_op     (slv_row_op),
        .slv_row_meta   (slv_row_meta),
        .slv_row_u      (slv_row_u),
        .slv_row_b      (slv_row_b)
    );

    // Determinant and numerators
    wire        slv_num_valid;
    wire [ 1:0] slv_num_phase;
    wire [ 2:0] slv_num_meta;
    wire [61:0] slv_num_n;
    wire        slv_det_valid;
    wire        slv_det_neg;
    wire        slv_det_drop;
    wire [ 5:0] slv_det_msb;
    wire [55:0] slv_det_abs;
    wire [31:0] slv_det_mant;

    hem_solver_cramer u_cramer (
        .clk          (clk),
        .rst_n        (rst_n),
        .slv_clear    (slv_clear),
        .slv_3d       (slv_3d),
        .reg_cond_thr (reg_cond_thr),
        .slv_row_valid(slv_row_valid),
        .slv_row_op   (slv_row_op),
        .slv_row_meta (slv_row_meta),
        .slv_row_u    (slv_row_u),
        .slv_row_b    (slv_row_b),
        .slv_num_valid(slv_num_valid),
        .slv_num_phase(slv_num_phase),
        .slv_num_meta (slv_num_meta),
        .slv_num_n    (slv_num_n),
        .slv_det_valid(slv_det_valid),
        .slv_det_neg  (slv_det_neg),
        .slv_det_drop (slv_det_drop),
        .slv_det_msb  (slv_det_msb),
        .slv_det_abs  (slv_det_abs),
        .slv_det_mant (slv_det_mant)
    );

    // Exact quotient, saturation and envelope
    wire               slv_push;
    wire               slv_out_eos;
    wire               slv_out_prior;
    wire               slv_out_first;
    wire               slv_out_tag;
    wire [2*VEL_W-1:0] slv_out_vxy;
    wire [  VEL_W-1:0] slv_out_vz;

    hem_solver_div u_div (
        .clk            (clk),
        .rst_n          (rst_n),
        .slv_clear      (slv_clear),
        .slv_3d         (slv_3d),
        .reg_prior_valid(reg_prior_valid),
        .reg_envelope   (reg_envelope),
        .slv_vp_x       (slv_vp_x),
        .slv_vp_y       (slv_vp_y),
        .slv_num_valid  (slv_num_valid),
        .slv_num_phase  (slv_num_phase),
        .slv_num_meta   (slv_num_meta),
        .slv_num_n      (slv_num_n),
        .slv_det_valid  (slv_det_valid),
        .slv_det_neg    (slv_det_neg),
        .slv_det_drop   (slv_det_drop),
        .slv_det_msb    (slv_det_msb),
        .slv_det_abs    (slv_det_abs),
        .slv_det_mant   (slv_det_mant),
        .slv_token_done (slv_token_done),
        .slv_push       (slv_push),
        .slv_out_eos    (slv_out_eos),
        .slv_out_prior  (slv_out_prior),
        .slv_out_first  (slv_out_first),
        .slv_out_tag    (slv_out_tag),
        .slv_out_vel    (slv_out_vxy),
        .slv_out_vz     (slv_out_vz)
    );

    assign slv_prior_vel = {{VEL_W{1'b0}}, slv_vp_y, slv_vp_x};

    // Output queue, tagged with the fit so that a stop drops stale hypotheses
    wire [     OUT_W-1:0] slv_out_push_data;
    wire [     OUT_W-1:0] slv_out_pop_data;
    wire [HEM_VEL3_W-1:0] slv_out_vel;
    // Credits keep the queue from filling, so its full flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                  slv_out_full;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  slv_out_empty;
    wire                  slv_out_pop;
    wire                  slv_out_current;

    assign slv_out_vel = slv_out_eos ? {HEM_VEL3_W{1'b0}} :
                         slv_out_prior ? slv_prior_vel : {slv_out_vz, slv_out_vxy};
    assign slv_out_push_data = {
        slv_gen, slv_out_eos, slv_out_first && !slv_out_eos, slv_out_tag, slv_out_vel
    };
    assign slv_out_current = !slv_out_empty && slv_active && (slv_out_pop_data[OUT_W-1] == slv_gen);
    assign slv_out_pop = !slv_out_empty && (!slv_out_current || hyp_hyp_ready);

    hem_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (slv_push),
        .push_data(slv_out_push_data),
        .full     (slv_out_full),
        .pop      (slv_out_pop),
        .pop_data (slv_out_pop_data),
        .empty    (slv_out_empty),
        .level    (slv_out_level)
    );

    assign slv_hyp_valid = slv_out_current;
    assign slv_hyp_eos = slv_out_pop_data[OUT_W-2];
    assign slv_hyp_set_first = slv_out_pop_data[OUT_W-3];
    assign slv_hyp_tag = slv_out_pop_data[OUT_W-4];
    assign slv_hyp_vel = slv_out_pop_data[HEM_VEL3_W-1:0];

endmodule
