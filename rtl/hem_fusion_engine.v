// Fusion arithmetic engine

module hem_fusion_engine (
    clk,
    rst_n,
    fus_prog_start,
    fus_prog_entry,
    fus_prog_sensor,
    fus_prog_bank,
    fus_prog_swap,
    fus_acc_start,
    fus_acc_sensor,
    fus_acc_bank,
    fus_acc_reject,
    fus_clear,
    fus_clear_reject,
    fus_relabel_clear,
    fus_capture,
    fus_capture_sensor,
    ref_info,
    ref_infovec,
    reg_prior_speed,
    reg_prior_yaw,
    reg_mount_x,
    reg_mount_y,
    reg_mount_z,
    reg_min_speed,
    reg_inlier_thr,
    fus_vx,
    fus_vy,
    fus_ldl_x,
    fus_ldl_inverse_out,
    fus_idle,
    fus_free,
    fus_bank0,
    fus_bank1,
    fus_bank_reject,
    fus_fb_speed,
    fus_fb_yaw,
    fus_twist,
    fus_cov,
    fus_mon_error,
    fus_predict_vel
);

    `include "hem_params.vh"
    `include "hem_fusion_program.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer BANKS = 2;
    localparam integer FW = HEM_FLT_W;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer ENTRIES = 20;
    localparam integer TAG_W = FUS_CODE_W + HEM_SENSOR_W + 1;
    localparam integer PORTS = 4;
    localparam integer FIX_W = HEM_VEL_W + 1;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer TWIST_W = HEM_TWIST_STATES * WORD_W;
    localparam integer COV_W = HEM_TWIST_TRI * WORD_W;
    localparam integer BANK_W = ENTRIES * FW;
    localparam integer MUL_LAT = HEM_FMUL_LAT;
    localparam integer ADD_LAT = HEM_FADD_LAT;
    localparam integer CONV_LAT = HEM_FCONV_LAT;
    localparam [FUS_INDEX_W-1:0] LAST_ENTRY = 5'd19;
    localparam [FUS_INDEX_W-1:0] OUT_YAW = FUS_OUT_ERROR;
    localparam [FUS_INDEX_W-1:0] OUT_RELABEL = FUS_OUT_RELABEL;
    localparam integer RELABEL_W = S * HEM_VEL3_W;
    localparam integer OUT_COV = HEM_TWIST_STATES;

    // Write-back ports
    localparam integer WB_MUL = 0;
    localparam integer WB_ADD = 1;
    localparam integer WB_CIN = 2;
    localparam integer WB_RECIP = 3;

    input wire clk;
    input wire rst_n;

    // Program and sum requests
    input wire fus_prog_start;
    input wire [FUS_PC_W-1:0] fus_prog_entry;
    input wire [HEM_SENSOR_W-1:0] fus_prog_sensor;
    input wire fus_prog_bank;
    input wire fus_prog_swap;
    input wire fus_acc_start;
    input wire [HEM_SENSOR_W-1:0] fus_acc_sensor;
    input wire fus_acc_bank;
    input wire fus_acc_reject;
    input wire [BANKS-1:0] fus_clear;
    input wire fus_clear_reject;
    input wire fus_relabel_clear;

    // Refiner hand-over
    input wire fus_capture;
    input wire [HEM_SENSOR_W-1:0] fus_capture_sensor;
    input wire [HEM_REF_TRI*FW-1:0] ref_info;
    input wire [HEM_REF_STATES*FW-1:0] ref_infovec;

    // Fixed-point sources
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_x;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_y;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_z;
    input wire [HEM_MIN_SPEED_W-1:0] reg_min_speed;
    input wire [HEM_THR_W-1:0] reg_inlier_thr;
    input wire [S*HEM_VEL_W-1:0] fus_vx;
    input wire [S*HEM_VEL_W-1:0] fus_vy;

    // Solve results
    input wire [HEM_LDL_MAX_N*FW-1:0] fus_ldl_x;
    input wire [HEM_LDL_TRI*FW-1:0] fus_ldl_inverse_out;

    // State and results
    output wire fus_idle;
    output wire fus_free;
    output wire [BANK_W-1:0] fus_bank0;
    output wire [BANK_W-1:0] fus_bank1;
    output wire [BANK_W-1:0] fus_bank_reject;
    output wire [FW-1:0] fus_fb_speed;
    output wire [FW-1:0] fus_fb_yaw;
    output reg [TWIST_W-1:0] fus_twist;
    output reg [COV_W-1:0] fus_cov;
    output reg [HEM_YAW_ERR_W-1:0] fus_mon_error;
    output reg [RELABEL_W-1:0] fus_predict_vel;

    // Program and sum issue
    reg                             fus_prog_run;
    reg  [            FUS_PC_W-1:0] fus_pc;
    reg  [        HEM_SENSOR_W-1:0] fus_run_sensor;
    reg                             fus_run_bank;
    reg                             fus_run_swap;
    wire [         FUS_INSTR_W-1:0] fus_instr;
    wire [          FUS_CODE_W-1:0] fus_instr_a;
    wire [          FUS_CODE_W-1:0] fus_instr_b;
    wire [          FUS_CODE_W-1:0] fus_instr_dst;
    reg                             fus_acc_run;
    reg  [         FUS_INDEX_W-1:0] fus_acc_index;
    reg  [        HEM_SENSOR_W-1:0] fus_acc_run_sensor;
    reg                             fus_acc_run_bank;
    reg                             fus_acc_run_reject;
    wire [          FUS_KIND_W-1:0] fus_acc_kind;
    wire                            fus_busy;
    wire                            fus_issue;
    wire [          FUS_UNIT_W-1:0] fus_issue_unit;
    wire [          FUS_CODE_W-1:0] fus_issue_a;
    wire [          FUS_CODE_W-1:0] fus_issue_b;
    wire [          FUS_CODE_W-1:0] fus_issue_dst;
    wire                            fus_issue_neg;
    wire [        HEM_SENSOR_W-1:0] fus_issue_sensor;
    wire                            fus_issue_bank;
    wire                            fus_instr_wait;
    wire                            fus_instr_last;

    // Read and execute stages
    reg                             fus_rd_valid;
    reg  [          FUS_UNIT_W-1:0] fus_rd_unit;
    reg  [          FUS_CODE_W-1:0] fus_rd_a;
    reg  [          FUS_CODE_W-1:0] fus_rd_b;
    reg  [          FUS_CODE_W-1:0] fus_rd_dst;
    reg                             fus_rd_neg;
    reg  [        HEM_SENSOR_W-1:0] fus_rd_sensor;
    reg                             fus_rd_bank;
    reg                             fus_ex_valid;
    reg  [          FUS_UNIT_W-1:0] fus_ex_unit;
    reg  [               TAG_W-1:0] fus_ex_tag;
    reg                             fus_ex_neg;
    reg  [               FIX_W-1:0] fus_ex_fix;
    reg  [               EXP_W-1:0] fus_ex_exp;
    reg  [               FIX_W-1:0] fus_fix_value;
    reg  [               EXP_W-1:0] fus_fix_exp;
    wire [                  FW-1:0] fus_operand_a;
    wire [                  FW-1:0] fus_operand_b;

    // Unit results and their tags
    wire                            fus_mul_valid;
    wire [                  FW-1:0] fus_mul_value;
    wire                            fus_add_valid;
    wire [                  FW-1:0] fus_add_value;
    wire                            fus_cin_valid;
    wire [                  FW-1:0] fus_cin_value;
    wire                            fus_cout_valid;
    wire [              WORD_W-1:0] fus_cout_value;
    wire                            fus_recip_ready;
    wire                            fus_recip_valid;
    wire [                  FW-1:0] fus_recip_value;
    reg  [       MUL_LAT*TAG_W-1:0] fus_mul_tags;
    reg  [             MUL_LAT-1:0] fus_mul_pending;
    reg  [             MUL_LAT-1:0] fus_mul_negs;
    reg  [       ADD_LAT*TAG_W-1:0] fus_add_tags;
    reg  [             ADD_LAT-1:0] fus_add_pending;
    reg  [      CONV_LAT*TAG_W-1:0] fus_cin_tags;
    reg  [            CONV_LAT-1:0] fus_cin_pending;
    reg  [CONV_LAT*FUS_INDEX_W-1:0] fus_cout_indices;
    reg  [CONV_LAT*HEM_SENSOR_W-1:0] fus_cout_sensors;
    reg  [            CONV_LAT-1:0] fus_cout_pending;
    reg  [               TAG_W-1:0] fus_recip_tag;
    reg                             fus_recip_pending;
    wire [               PORTS-1:0] fus_wb_valid;
    wire [         PORTS*TAG_W-1:0] fus_wb_tag;
    wire [            PORTS*FW-1:0] fus_wb_value;
    wire [         FUS_INDEX_W-1:0] fus_cout_index;
    wire [        HEM_SENSOR_W-1:0] fus_cout_sensor;
    wire [                  FW-1:0] fus_mul_signed;

    // Programs
    hem_fusion_program u_program (
        .fus_pc   (fus_pc),
        .fus_instr(fus_instr)
    );

    assign fus_instr_wait = fus_instr[F_WAIT_BIT];
    assign fus_instr_last = fus_instr[F_LAST_BIT];

    // Take a program or a sum when the sequencer asks for it
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_prog_run       <= 1'b0;
            fus_pc             <= {FUS_PC_W{1'b0}};
            fus_run_sensor     <= {HEM_SENSOR_W{1'b0}};
            fus_run_bank       <= 1'b0;
            fus_run_swap       <= 1'b0;
            fus_acc_run        <= 1'b0;
            fus_acc_index      <= {FUS_INDEX_W{1'b0}};
            fus_acc_run_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_acc_run_bank   <= 1'b0;
            fus_acc_run_reject <= 1'b0;
        end else begin
            if (fus_prog_start) begin
                fus_prog_run   <= 1'b1;
                fus_pc         <= fus_prog_entry;
                fus_run_sensor <= fus_prog_sensor;
                fus_run_bank   <= fus_prog_bank;
                fus_run_swap   <= fus_prog_swap;
            end else if (fus_prog_run && fus_issue) begin
                fus_pc <= fus_pc + {{(FUS_PC_W - 1) {1'b0}}, 1'b1};
                if (fus_instr_last) begin
                    fus_prog_run <= 1'b0;
                end
            end

            // Add one entry per cycle
            if (fus_acc_start) begin
                fus_acc_run        <= 1'b1;
                fus_acc_index      <= {FUS_INDEX_W{1'b0}};
                fus_acc_run_sensor <= fus_acc_sensor;
                fus_acc_run_bank   <= fus_acc_bank;
                fus_acc_run_reject <= fus_acc_reject;
            end else if (fus_acc_run) begin
                fus_acc_index <= fus_acc_index + {{(FUS_INDEX_W - 1) {1'b0}}, 1'b1};
                if (fus_acc_index == LAST_ENTRY) begin
                    fus_acc_run <= 1'b0;
                end
            end
        end
    end

    // Issue from the running program or the running sum, one operation per cycle
    // An operation flagged to wait issues only when every earlier result is written back.
    assign fus_busy = fus_rd_valid || fus_ex_valid || (|fus_mul_pending) || (|fus_add_pending)
        || (|fus_cin_pending) || (|fus_cout_pending) || fus_recip_pending;
    assign fus_free = !fus_prog_run && !fus_acc_run && !fus_prog_start && !fus_acc_start;
    assign fus_idle = !fus_busy && fus_free;
    assign fus_issue = fus_acc_run || (fus_prog_run && !(fus_instr_wait && fus_busy)
        && !(fus_issue_unit == U_RECIP && !fus_recip_ready));
    assign fus_acc_kind = fus_acc_run_reject ? K_REJ : K_ACC;
    assign fus_issue_unit = fus_acc_run ? U_ADD : fus_instr[FUS_INSTR_W-1-:FUS_UNIT_W];
    assign fus_issue_a = fus_acc_run ? {fus_acc_kind, fus_acc_index} : fus_instr_a;
    assign fus_issue_b = fus_acc_run ? {K_CS, fus_acc_index} : fus_instr_b;
    assign fus_issue_dst = fus_acc_run ? {fus_acc_kind, fus_acc_index} : fus_instr_dst;

    // Trade the roles of bank 0 and the reject bank for a program that reads the twist sums
    // The dependence test keeps its temporaries in the bank that did not give the twist.
    assign fus_instr_a = swap_kind(fus_instr[FUS_A_LSB+:FUS_CODE_W], fus_run_swap);
    assign fus_instr_b = swap_kind(fus_instr[FUS_B_LSB+:FUS_CODE_W], fus_run_swap);
    assign fus_instr_dst = swap_kind(fus_instr[FUS_DST_LSB+:FUS_CODE_W], fus_run_swap);
    assign fus_issue_neg = !fus_acc_run && fus_instr[F_NEG_BIT];
    assign fus_issue_sensor = fus_acc_run ? fus_acc_run_sensor : fus_run_sensor;
    assign fus_issue_bank = fus_acc_run ? fus_acc_run_bank : fus_run_bank;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_rd_valid  <= 1'b0;
            fus_rd_unit   <= U_NONE;
            fus_rd_a      <= {FUS_CODE_W{1'b0}};
            fus_rd_b      <= {FUS_CODE_W{1'b0}};
            fus_rd_dst    <= {FUS_CODE_W{1'b0}};
            fus_rd_neg    <= 1'b0;
            fus_rd_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_rd_bank   <= 1'b0;
        end else begin
            fus_rd_valid <= fus_issue && fus_issue_unit != U_NONE;
            if (fus_issue) begin
                fus_rd_unit   <= fus_issue_unit;
                fus_rd_a      <= fus_issue_a;
                fus_rd_b      <= fus_issue_b;
                fus_rd_dst    <= fus_issue_dst;
                fus_rd_neg    <= fus_issue_neg;
                fus_rd_sensor <= fus_issue_sensor;
                fus_rd_bank   <= fus_issue_bank;
            end
        end
    end

    // Select the fixed-point source of a conversion
    reg [HEM_MOUNT_W-1:0] fus_fix_mount_x;
    reg [HEM_MOUNT_W-1:0] fus_fix_mount_y;
    reg [HEM_MOUNT_W-1:0] fus_fix_mount_z;
    reg [HEM_VEL_W-1:0] fus_fix_vx;
    reg [HEM_VEL_W-1:0] fus_fix_vy;
    integer slot;

    always @(*) begin
        fus_fix_mount_x = {HEM_MOUNT_W{1'b0}};
        fus_fix_mount_y = {HEM_MOUNT_W{1'b0}};
        fus_fix_mount_z = {HEM_MOUNT_W{1'b0}};
        fus_fix_vx      = {HEM_VEL_W{1'b0}};
        fus_fix_vy      = {HEM_VEL_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (fus_rd_sensor == slot[HEM_SENSOR_W-1:0]) begin
                fus_fix_mount_x = reg_mount_x[slot*HEM_MOUNT_W+:HEM_MOUNT_W];
                fus_fix_mount_y = reg_mount_y[slot*HEM_MOUNT_W+:HEM_MOUNT_W];
                fus_fix_mount_z = reg_mount_z[slot*HEM_MOUNT_W+:HEM_MOUNT_W];
                fus_fix_vx      = fus_vx[slot*HEM_VEL_W+:HEM_VEL_W];
                fus_fix_vy      = fus_vy[slot*HEM_VEL_W+:HEM_VEL_W];
            end
        end
    end

    always @(*) begin
        fus_fix_exp = -10'sd10;
        case (fus_rd_a[3:0])
            4'd0: begin
                fus_fix_value = {
                    {(FIX_W - HEM_MOUNT_W) {fus_fix_mount_x[HEM_MOUNT_W-1]}}, fus_fix_mount_x
                };
            end
            4'd1: begin
                fus_fix_value = {
                    {(FIX_W - HEM_MOUNT_W) {fus_fix_mount_y[HEM_MOUNT_W-1]}}, fus_fix_mount_y
                };
            end
            4'd2: begin
                fus_fix_value = {
                    {(FIX_W - HEM_MOUNT_W) {fus_fix_mount_z[HEM_MOUNT_W-1]}}, fus_fix_mount_z
                };
            end
            4'd3: begin
                fus_fix_value = {fus_fix_vx[HEM_VEL_W-1], fus_fix_vx};
                fus_fix_exp   = -10'sd11;
            end
            4'd4: begin
                fus_fix_value = {fus_fix_vy[HEM_VEL_W-1], fus_fix_vy};
                fus_fix_exp   = -10'sd11;
            end
            4'd5: begin
                fus_fix_value = {{(FIX_W - HEM_MIN_SPEED_W) {1'b0}}, reg_min_speed};
                fus_fix_exp   = -10'sd9;
            end
            4'd6:    fus_fix_value = {reg_prior_speed[HEM_VEL_W-1], reg_prior_speed};
            4'd8: begin
                fus_fix_value = {{(FIX_W - HEM_THR_W) {1'b0}}, reg_inlier_thr};
                fus_fix_exp   = -10'sd9;
            end
            default: fus_fix_value = {reg_prior_yaw[HEM_VEL_W-1], reg_prior_yaw};
        endcase
    end

    // Operand store
    hem_fusion_store u_store (
        .clk                (clk),
        .rst_n              (rst_n),
        .fus_capture        (fus_capture),
        .fus_capture_sensor (fus_capture_sensor),
        .fus_capture_info   (ref_info),
        .fus_capture_infovec(ref_infovec),
        .fus_clear          (fus_clear),
        .fus_clear_reject   (fus_clear_reject),
        .fus_wb_valid       (fus_wb_valid),
        .fus_wb_tag         (fus_wb_tag),
        .fus_wb_value       (fus_wb_value),
        .fus_read_valid     (fus_rd_valid),
        .fus_read_a         (fus_rd_a),
        .fus_read_b         (fus_rd_b),
        .fus_read_sensor    (fus_rd_sensor),
        .fus_read_bank      (fus_rd_bank),
        .ldl_x              (fus_ldl_x),
        .ldl_inverse        (fus_ldl_inverse_out),
        .fus_operand_a      (fus_operand_a),
        .fus_operand_b      (fus_operand_b),
        .fus_bank0          (fus_bank0),
        .fus_bank1          (fus_bank1),
        .fus_bank_reject    (fus_bank_reject),
        .fus_fb_speed       (fus_fb_speed),
        .fus_fb_yaw         (fus_fb_yaw)
    );

    // Execute stage, aligned with the registered operands
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_ex_valid <= 1'b0;
            fus_ex_unit  <= U_NONE;
            fus_ex_tag   <= {TAG_W{1'b0}};
            fus_ex_neg   <= 1'b0;
            fus_ex_fix   <= {FIX_W{1'b0}};
            fus_ex_exp   <= {EXP_W{1'b0}};
        end else begin
            fus_ex_valid <= fus_rd_valid;
            if (fus_rd_valid) begin
                fus_ex_unit <= fus_rd_unit;
                fus_ex_tag  <= {fus_rd_dst, fus_rd_sensor, fus_rd_bank};
                fus_ex_neg  <= fus_rd_neg;
                fus_ex_fix  <= fus_fix_value;
                if (fus_rd_unit == U_COUT) begin
                    if (fus_rd_dst[FUS_INDEX_W-1:0] < OUT_COV[FUS_INDEX_W-1:0]) begin
                        fus_ex_exp <= -10'sd10;
                    end else if (fus_rd_dst[FUS_INDEX_W-1:0] < OUT_YAW) begin
                        fus_ex_exp <= -10'sd24;
                    end else if (fus_rd_dst[FUS_INDEX_W-1:0] == OUT_YAW) begin
                        fus_ex_exp <= 10'sd0;
                    end else begin
                        fus_ex_exp <= -10'sd11;
                    end
                end else begin
                    fus_ex_exp <= fus_fix_exp;
                end
            end
        end
    end

    // Arithmetic units
    hem_fmul u_fmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fus_ex_valid && fus_ex_unit == U_MUL),
        .in_a     (fus_operand_a),
        .in_b     (fus_operand_b),
        .out_valid(fus_mul_valid),
        .out_value(fus_mul_value)
    );

    hem_fadd u_fadd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fus_ex_valid && (fus_ex_unit == U_ADD || fus_ex_unit == U_SUB)),
        .in_a       (fus_operand_a),
        .in_b       (fus_operand_b),
        .in_subtract(fus_ex_unit == U_SUB),
        .out_valid  (fus_add_valid),
        .out_value  (fus_add_value)
    );

    hem_fconv_in #(
        .IN_W(FIX_W)
    ) u_fconv_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fus_ex_valid && fus_ex_unit == U_CIN),
        .in_value (fus_ex_fix),
        .in_exp   (fus_ex_exp),
        .out_valid(fus_cin_valid),
        .out_value(fus_cin_value)
    );

    hem_fconv_out #(
        .OUT_W(WORD_W)
    ) u_fconv_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fus_ex_valid && fus_ex_unit == U_COUT),
        .in_value (fus_operand_a),
        .in_exp   (fus_ex_exp),
        .out_valid(fus_cout_valid),
        .out_value(fus_cout_value)
    );

    hem_frecip u_frecip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fus_ex_valid && fus_ex_unit == U_RECIP),
        .in_ready (fus_recip_ready),
        .in_a     (fus_operand_a),
        .out_valid(fus_recip_valid),
        .out_value(fus_recip_value)
    );

    // Carry the destination of every operation alongside its unit
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_mul_tags      <= {(MUL_LAT * TAG_W) {1'b0}};
            fus_mul_pending   <= {MUL_LAT{1'b0}};
            fus_mul_negs      <= {MUL_LAT{1'b0}};
            fus_add_tags      <= {(ADD_LAT * TAG_W) {1'b0}};
            fus_add_pending   <= {ADD_LAT{1'b0}};
            fus_cin_tags      <= {(CONV_LAT * TAG_W) {1'b0}};
            fus_cin_pending   <= {CONV_LAT{1'b0}};
            fus_cout_indices  <= {(CONV_LAT * FUS_INDEX_W) {1'b0}};
            fus_cout_sensors  <= {(CONV_LAT * HEM_SENSOR_W) {1'b0}};
            fus_cout_pending  <= {CONV_LAT{1'b0}};
            fus_recip_tag     <= {TAG_W{1'b0}};
            fus_recip_pending <= 1'b0;
        end else begin
            fus_mul_tags <= {fus_mul_tags[0+:(MUL_LAT-1)*TAG_W], fus_ex_tag};
            fus_mul_pending <= {
                fus_mul_pending[0+:MUL_LAT-1], fus_ex_valid && fus_ex_unit == U_MUL
            };
            fus_mul_negs <= {fus_mul_negs[0+:MUL_LAT-1], fus_ex_neg};
            fus_add_tags <= {fus_add_tags[0+:(ADD_LAT-1)*TAG_W], fus_ex_tag};
            fus_add_pending <= {
                fus_add_pending[0+:ADD_LAT-1],
                fus_ex_valid && (fus_ex_unit == U_ADD || fus_ex_unit == U_SUB)
            };
            fus_cin_tags <= {fus_cin_tags[0+:(CONV_LAT-1)*TAG_W], fus_ex_tag};
            fus_cin_pending <= {
                fus_cin_pending[0+:CONV_LAT-1], fus_ex_valid && fus_ex_unit == U_CIN
            };
            fus_cout_indices <= {
                fus_cout_indices[0+:(CONV_LAT-1)*FUS_INDEX_W],
                fus_ex_tag[1+HEM_SENSOR_W+:FUS_INDEX_W]
            };
            fus_cout_sensors <= {
                fus_cout_sensors[0+:(CONV_LAT-1)*HEM_SENSOR_W], fus_ex_tag[1+:HEM_SENSOR_W]
            };
            fus_cout_pending <= {
                fus_cout_pending[0+:CONV_LAT-1], fus_ex_valid && fus_ex_unit == U_COUT
            };
            if (fus_ex_valid && fus_ex_unit == U_RECIP) begin
                fus_recip_tag     <= fus_ex_tag;
                fus_recip_pending <= 1'b1;
            end else if (fus_recip_valid) begin
                fus_recip_pending <= 1'b0;
            end
        end
    end

    // Write the results back
    // Only products are negated, and a zero keeps its sign bit clear.
    assign fus_mul_signed = {
        fus_mul_value[FW-1] ^ (fus_mul_negs[MUL_LAT-1] && fus_mul_value[HEM_FLT_MAG_W-1:0] != 0),
        fus_mul_value[FW-2:0]
    };
    assign fus_wb_valid[WB_MUL] = fus_mul_valid;
    assign fus_wb_valid[WB_ADD] = fus_add_valid;
    assign fus_wb_valid[WB_CIN] = fus_cin_valid;
    assign fus_wb_valid[WB_RECIP] = fus_recip_valid;
    assign fus_wb_tag[WB_MUL*TAG_W+:TAG_W] = fus_mul_tags[(MUL_LAT-1)*TAG_W+:TAG_W];
    assign fus_wb_tag[WB_ADD*TAG_W+:TAG_W] = fus_add_tags[(ADD_LAT-1)*TAG_W+:TAG_W];
    assign fus_wb_tag[WB_CIN*TAG_W+:TAG_W] = fus_cin_tags[(CONV_LAT-1)*TAG_W+:TAG_W];
    assign fus_wb_tag[WB_RECIP*TAG_W+:TAG_W] = fus_recip_tag;
    assign fus_wb_value[WB_MUL*FW+:FW] = fus_mul_signed;
    assign fus_wb_value[WB_ADD*FW+:FW] = fus_add_value;
    assign fus_wb_value[WB_CIN*FW+:FW] = fus_cin_value;
    assign fus_wb_value[WB_RECIP*FW+:FW] = fus_recip_value;
    assign fus_cout_index = fus_cout_indices[(CONV_LAT-1)*FUS_INDEX_W+:FUS_INDEX_W];
    assign fus_cout_sensor = fus_cout_sensors[(CONV_LAT-1)*HEM_SENSOR_W+:HEM_SENSOR_W];

    // Output words
    always @(posedge clk or negedge rst_n) begin : out_write
        integer word;
        if (!rst_n) begin
            fus_twist     <= {TWIST_W{1'b0}};
            fus_cov       <= {COV_W{1'b0}};
            fus_mon_error <= {HEM_YAW_ERR_W{1'b0}};
        end else if (fus_cout_valid) begin
            for (word = 0; word < HEM_TWIST_STATES; word = word + 1) begin
                if (fus_cout_index == word[FUS_INDEX_W-1:0]) begin
                    fus_twist[word*WORD_W+:WORD_W] <= fus_cout_value;
                end
            end
            for (word = 0; word < HEM_TWIST_TRI; word = word + 1) begin
                if (fus_cout_index == word[FUS_INDEX_W-1:0] + OUT_COV[FUS_INDEX_W-1:0]) begin
                    fus_cov[word*WORD_W+:WORD_W] <= fus_cout_value;
                end
            end
            if (fus_cout_index == OUT_YAW) begin
                fus_mon_error <= sat_error(fus_cout_value);
            end
        end
    end

    // Velocities that the twist predicts for the relabel candidates, cleared at every commit
    always @(posedge clk or negedge rst_n) begin : relabel_write
        integer sensor;
        integer row;
        if (!rst_n) begin
            fus_predict_vel <= {RELABEL_W{1'b0}};
        end else if (fus_relabel_clear) begin
            fus_predict_vel <= {RELABEL_W{1'b0}};
        end else if (fus_cout_valid) begin
            for (sensor = 0; sensor < S; sensor = sensor + 1) begin
                for (row = 0; row < 3; row = row + 1) begin
                    if (fus_cout_sensor == sensor[HEM_SENSOR_W-1:0]
                        && fus_cout_index == OUT_RELABEL + row[FUS_INDEX_W-1:0]) begin
                        fus_predict_vel[sensor*HEM_VEL3_W+row*HEM_VEL_W+:HEM_VEL_W] <= sat_velocity(fus_cout_value);
                    end
                end
            end
        end
    end

    // Saturate a word to the velocity width
    function [HEM_VEL_W-1:0] sat_velocity;
        input [WORD_W-1:0] value;
        begin
            if ($signed(value) > $signed(32'h0007_FFFF)) begin
                sat_velocity = 20'h7FFFF;
            end else if ($signed(value) < $signed(32'hFFF8_0000)) begin
                sat_velocity = 20'h80000;
            end else begin
                sat_velocity = value[HEM_VEL_W-1:0];
            end
        end
    endfunction

    // Exchange the bank 0 and reject kinds of an operand code
    function [FUS_CODE_W-1:0] swap_kind;
        input [FUS_CODE_W-1:0] code;
        input swap;
        begin
            swap_kind = code;
            if (swap && code[FUS_CODE_W-1:FUS_INDEX_W] == K_ACC) begin
                swap_kind[FUS_CODE_W-1:FUS_INDEX_W] = K_REJ;
            end else if (swap && code[FUS_CODE_W-1:FUS_INDEX_W] == K_REJ) begin
                swap_kind[FUS_CODE_W-1:FUS_INDEX_W] = K_ACC;
            end
        end
    endfunction

    // Saturate a word to the error width
    function [HEM_YAW_ERR_W-1:0] sat_error;
        input [WORD_W-1:0] value;
        begin
            if ($signed(value) > $signed(32'h0000_7FFF)) begin
                sat_error = 16'h7FFF;
            end else if ($signed(value) < $signed(32'hFFFF_8000)) begin
                sat_error = 16'h8000;
            end else begin
                sat_error = value[HEM_YAW_ERR_W-1:0];
            end
        end
    endfunction

endmodule
