// Per-sensor registers

module hem_regs_sensor (
    clk,
    rst_n,
    reg_apb_write,
    reg_word,
    pwdata,
    pstrb,
    frm_commit,
    reg_count_shd,
    reg_alias_shd,
    reg_mount_x,
    reg_mount_y,
    reg_mount_z,
    reg_mount_yaw,
    reg_mount_pitch,
    reg_mount_roll,
    reg_vunamb,
    reg_scfg_flat,
    reg_vu_low,
    reg_step_bad,
    reg_mount_change,
    reg_mount_moved
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;
    localparam integer FIELD_W = 16;
    localparam integer FIELD_STRB_W = FIELD_W / 8;
    localparam integer ALIAS_STEP_W = 16;
    localparam integer SENSOR_REGS = 7;
    localparam integer SCFG_WORDS = S * SENSOR_REGS;
    localparam [HEM_VU_W-1:0] VUNAMB_MIN = 16'd512;

    // Per-sensor words, counted from MOUNT_X
    localparam integer FIELD_MOUNT_X = 0;
    localparam integer FIELD_MOUNT_Y = 1;
    localparam integer FIELD_MOUNT_Z = 2;
    localparam integer FIELD_MOUNT_YAW = 3;
    localparam integer FIELD_MOUNT_PITCH = 4;
    localparam integer FIELD_MOUNT_ROLL = 5;
    localparam integer FIELD_VUNAMB = 6;

    input wire clk;
    input wire rst_n;

    // Register access, of which only the low half-word is written
    input wire reg_apb_write;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [FIELD_W-1:0] pwdata;
    input wire [FIELD_STRB_W-1:0] pstrb;
    input wire frm_commit;

    // Shadow words of the frame configuration
    input wire [HEM_SENSOR_W-1:0] reg_count_shd;
    input wire [ALIAS_STEP_W-1:0] reg_alias_shd;

    // Active configuration
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_x;
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_y;
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_z;
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_pitch;
    output reg [S*HEM_MOUNT_W-1:0] reg_mount_roll;
    output reg [S*HEM_VU_W-1:0] reg_vunamb;

    // Shadow words and checks
    output wire [SCFG_WORDS*16-1:0] reg_scfg_flat;
    output wire [S-1:0] reg_vu_low;
    output wire [S-1:0] reg_step_bad;
    output wire [S-1:0] reg_mount_change;
    output wire [S-1:0] reg_mount_moved;

    // Per-sensor shadow registers
    genvar index;
    generate
        for (index = 0; index < SCFG_WORDS; index = index + 1) begin : g_scfg
            localparam integer SENSOR = index / SENSOR_REGS;
            localparam integer FIELD = index % SENSOR_REGS;
            localparam [11:0] SENSOR_12 = SENSOR[11:0];
            localparam [11:0] FIELD_12 = FIELD[11:0];
            localparam [11:0] OFFSET = REG_SENSOR_BASE + SENSOR_12 * REG_SENSOR_STRIDE + FIELD_12 * 12'd4;
            reg [15:0] shadow;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    shadow <= 16'd0;
                end else if (reg_apb_write && reg_word == OFFSET[11:2]) begin
                    if (pstrb[0]) shadow[7:0] <= pwdata[7:0];
                    if (pstrb[1]) shadow[15:8] <= pwdata[15:8];
                end
            end

            assign reg_scfg_flat[index*16+:16] = shadow;
        end
    endgenerate

    // Check the unfolding limits of the configured sensors
    generate
        for (index = 0; index < S; index = index + 1) begin : g_legal
            localparam integer INDEX = index;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];
            wire [HEM_VU_W-1:0] vunamb;

            assign vunamb = reg_scfg_flat[(index*SENSOR_REGS+FIELD_VUNAMB)*16+:16];
            assign reg_vu_low[index] = (SENSOR < reg_count_shd) && (vunamb < VUNAMB_MIN);
            assign reg_step_bad[index] = (SENSOR < reg_count_shd)
                && ({1'b0, reg_alias_shd} >= {vunamb, 1'b0});

            // Note a mount angle that the START changes, to clear the calibration
            assign reg_mount_change[index] =
                (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_YAW)*16+:16] != reg_mount_yaw[index*16+:16])
                || (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_PITCH)*16+:16] != reg_mount_pitch[index*16+:16])
                || (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_ROLL)*16+:16] != reg_mount_roll[index*16+:16]);

            // Note a mount position that the START changes, to clear the ground state
            assign reg_mount_moved[index] =
                (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_X)*16+:16] != reg_mount_x[index*16+:16])
                || (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_Y)*16+:16] != reg_mount_y[index*16+:16])
                || (reg_scfg_flat[(index*SENSOR_REGS+FIELD_MOUNT_Z)*16+:16] != reg_mount_z[index*16+:16]);
        end
    endgenerate

    // Copy the per-sensor shadow registers at commit
    generate
        for (index = 0; index < S; index = index + 1) begin : g_commit
            localparam integer BASE = index * SENSOR_REGS;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    reg_mount_x[index*16+:16]            <= 16'd0;
                    reg_mount_y[index*16+:16]            <= 16'd0;
                    reg_mount_z[index*16+:16]            <= 16'd0;
                    reg_mount_yaw[index*16+:16]          <= 16'd0;
                    reg_mount_pitch[index*16+:16]        <= 16'd0;
                    reg_mount_roll[index*16+:16]         <= 16'd0;
                    reg_vunamb[index*HEM_VU_W+:HEM_VU_W] <= {HEM_VU_W{1'b0}};
                end else if (frm_commit) begin
                    reg_mount_x[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_X)*16+:16];
                    reg_mount_y[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_Y)*16+:16];
                    reg_mount_z[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_Z)*16+:16];
                    reg_mount_yaw[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_YAW)*16+:16];
                    reg_mount_pitch[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_PITCH)*16+:16];
                    reg_mount_roll[index*16+:16] <= reg_scfg_flat[(BASE+FIELD_MOUNT_ROLL)*16+:16];
                    reg_vunamb[index*HEM_VU_W+:HEM_VU_W] <= reg_scfg_flat[(BASE+FIELD_VUNAMB)*16+:16];
                end
            end
        end
    endgenerate

endmodule
