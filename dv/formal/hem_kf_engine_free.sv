// Filter engine with free results

module hem_kf_engine (
    clk,
    rst_n,
    eng_start,
    eng_job,
    eng_dt,
    eng_sample,
    eng_cfg,
    eng_meas_info,
    eng_meas_vec,
    eng_meas_held,
    eng_meas_failed,
    eng_meas_twist,
    eng_meas_twist_valid,
    eng_busy,
    eng_done,
    eng_initialized,
    eng_cur_words,
    eng_rec_words,
    eng_flags
);

    `include "hem_params.vh"
    `include "hem_kf.vh"
    `include "hem_kf_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer CFG_W = 2 * 32 + 11 * 24 + 4;

    input wire clk;
    input wire rst_n;
    input wire eng_start;
    input wire [2:0] eng_job;
    input wire [HEM_KF_TIME_W-1:0] eng_dt;
    input wire [HEM_KF_BEAT_W-1:0] eng_sample;
    input wire [CFG_W-1:0] eng_cfg;
    input wire [TRI*FW-1:0] eng_meas_info;
    input wire [N*FW-1:0] eng_meas_vec;
    input wire [N-1:0] eng_meas_held;
    input wire [N-1:0] eng_meas_failed;
    input wire [KFE_TWIST_WORDS*WORD_W-1:0] eng_meas_twist;
    input wire eng_meas_twist_valid;
    output wire eng_busy;
    output wire eng_done;
    output wire eng_initialized;
    output wire [HEM_KF_TWIST*WORD_W-1:0] eng_cur_words;
    output wire [HEM_KF_REC_W-1:0] eng_rec_words;
    output wire [15:0] eng_flags;

    (* anyseq *) reg free_done;
    (* anyseq *) reg free_initialized;
    (* anyseq *) reg [HEM_KF_TWIST*WORD_W-1:0] free_cur_words;
    (* anyseq *) reg [HEM_KF_REC_W-1:0] free_rec_words;
    (* anyseq *) reg [15:0] free_flags;
    reg running;

    // Track the job from its start to its done
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else if (eng_start) begin
            running <= 1'b1;
        end else if (free_done) begin
            running <= 1'b0;
        end
    end

    // Answer each job once, after any delay
    always @* begin
        if (!running) assume (!free_done);
    end

    assign eng_busy        = running;
    assign eng_done        = free_done;
    assign eng_initialized = free_initialized;
    assign eng_cur_words   = free_cur_words;
    assign eng_rec_words   = free_rec_words;
    assign eng_flags       = free_flags;

endmodule
