// Road band test of one label lane

module hem_labeler_ground (
    clk,
    lab_range,
    lab_ux,
    lab_uy,
    lab_uz,
    lab_plane,
    lab_slope,
    lab_floor,
    lab_lo,
    lab_hi,
    lab_on_road
);

    `include "hem_params.vh"
    `include "hem_ground.vh"

    localparam integer COS_W = HEM_COS_W;
    localparam integer RANGE_W = GND_RANGE_W;
    localparam integer FIELD_W = GND_PLANE_FIELD_W;
    localparam integer FRAC = GND_SLOPE_FRAC;
    localparam integer TOL_W = GND_TOL_W / 2;
    localparam integer RHO_PROD_W = 2 * COS_W;
    localparam integer TOL_PROD_W = GND_ANGLE_SLOPE_W + RANGE_W;
    localparam integer COORD_W = COS_W;
    localparam integer TILT_PROD_W = FIELD_W + COORD_W;
    localparam integer TILT_SUM_W = TILT_PROD_W + 1;
    localparam integer TILT_W = TILT_SUM_W - FRAC;
    localparam integer LIFT_W = COORD_W + 1;
    localparam integer ERR_W = TILT_W + 1;
    localparam signed [RHO_PROD_W-1:0] RHO_HALF = 1 <<< (FRAC - 1);
    localparam [TOL_PROD_W-1:0] TOL_HALF = 1 << (FRAC - 1);
    localparam signed [TILT_SUM_W-1:0] TILT_HALF = 1 <<< (FRAC - 1);

    input wire clk;
    input wire [RANGE_W-1:0] lab_range;
    input wire [COS_W-1:0] lab_ux;
    input wire [COS_W-1:0] lab_uy;
    input wire [COS_W-1:0] lab_uz;
    input wire [GND_PLANE_W-1:0] lab_plane;
    input wire [TOL_W-1:0] lab_slope;
    input wire [TOL_W-1:0] lab_floor;
    input wire [TOL_W-1:0] lab_lo;
    input wire [TOL_W-1:0] lab_hi;
    output wire lab_on_road;

    // Stage 1, range times the cosines and the band slope
    wire        [COS_W-1:0]      gnd_rho;
    reg signed  [RHO_PROD_W-1:0] gnd_px_g1;
    reg signed  [RHO_PROD_W-1:0] gnd_py_g1;
    reg signed  [RHO_PROD_W-1:0] gnd_pz_g1;
    reg         [TOL_PROD_W-1:0] gnd_pt_g1;
    reg                          gnd_window_g1;

    // Stage 2, rounded coordinates and the tolerance
    // The rounded-off bits of the products are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [RHO_PROD_W-1:0] gnd_dx_full;
    wire signed [RHO_PROD_W-1:0] gnd_dy_full;
    wire signed [RHO_PROD_W-1:0] gnd_dz_full;
    wire        [TOL_PROD_W-1:0] gnd_tol_full;
    /* verilator lint_on UNUSEDSIGNAL */
    wire        [TOL_W-1:0]      gnd_tol_product;
    reg         [COORD_W-1:0]    gnd_dx_g2;
    reg         [COORD_W-1:0]    gnd_dy_g2;
    reg         [COORD_W-1:0]    gnd_dz_g2;
    reg         [TOL_W-1:0]      gnd_tol_g2;
    reg                          gnd_window_g2;

    // Stages 3 to 8, tilt of the plane, residual and the band
    reg signed  [TILT_PROD_W-1:0] gnd_pa_g3;
    reg signed  [TILT_PROD_W-1:0] gnd_pb_g3;
    reg         [LIFT_W-1:0]      gnd_lift_g3;
    reg         [TOL_W-1:0]       gnd_tol_g3;
    reg                           gnd_window_g3;
    reg signed  [TILT_SUM_W-1:0]  gnd_sum_g4;
    reg         [LIFT_W-1:0]      gnd_lift_g4;
    reg         [TOL_W-1:0]       gnd_tol_g4;
    reg                           gnd_window_g4;
    // The rounded-off bits of the tilt are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [TILT_SUM_W-1:0]  gnd_tilt_full;
    /* verilator lint_on UNUSEDSIGNAL */
    reg         [TILT_W-1:0]      gnd_tilt_g5;
    reg         [LIFT_W-1:0]      gnd_lift_g5;
    reg         [TOL_W-1:0]       gnd_tol_g5;
    reg                           gnd_window_g5;
    reg         [ERR_W-1:0]       gnd_err_g6;
    reg         [TOL_W-1:0]       gnd_tol_g6;
    reg                           gnd_window_g6;
    reg         [ERR_W-1:0]       gnd_mag_g7;
    reg         [TOL_W-1:0]       gnd_tol_g7;
    reg                           gnd_window_g7;
    reg                           gnd_on_road_g8;

    wire        [FIELD_W-1:0]     gnd_h;
    wire        [FIELD_W-1:0]     gnd_a;
    wire        [FIELD_W-1:0]     gnd_b;

    assign gnd_h = lab_plane[GND_PLANE_H_LSB+:FIELD_W];
    assign gnd_a = lab_plane[GND_PLANE_A_LSB+:FIELD_W];
    assign gnd_b = lab_plane[GND_PLANE_B_LSB+:FIELD_W];
    assign gnd_rho = {{(COS_W - RANGE_W) {1'b0}}, lab_range};

    // Multiply the range by the cosines and the band slope
    always @(posedge clk) begin
        gnd_px_g1     <= $signed(gnd_rho) * $signed(lab_ux);
        gnd_py_g1     <= $signed(gnd_rho) * $signed(lab_uy);
        gnd_pz_g1     <= $signed(gnd_rho) * $signed(lab_uz);
        gnd_pt_g1     <= lab_slope * lab_range;
        gnd_window_g1 <= (lab_range >= lab_lo) && (lab_range <= lab_hi);
    end

    // Round the coordinates and floor the tolerance
    // A coordinate keeps 18 bits, enough for every range of a legal window
    assign gnd_dx_full = (gnd_px_g1 + RHO_HALF) >>> FRAC;
    assign gnd_dy_full = (gnd_py_g1 + RHO_HALF) >>> FRAC;
    assign gnd_dz_full = (gnd_pz_g1 + RHO_HALF) >>> FRAC;
    assign gnd_tol_full = (gnd_pt_g1 + TOL_HALF) >> FRAC;
    assign gnd_tol_product = gnd_tol_full[TOL_W-1:0];

    always @(posedge clk) begin
        gnd_dx_g2     <= gnd_dx_full[COORD_W-1:0];
        gnd_dy_g2     <= gnd_dy_full[COORD_W-1:0];
        gnd_dz_g2     <= gnd_dz_full[COORD_W-1:0];
        gnd_tol_g2    <= (gnd_tol_product > lab_floor) ? gnd_tol_product : lab_floor;
        gnd_window_g2 <= gnd_window_g1;
    end

    // Multiply the coordinates by the slopes and lift dz by the height
    always @(posedge clk) begin
        gnd_pa_g3     <= $signed(gnd_a) * $signed(gnd_dx_g2);
        gnd_pb_g3     <= $signed(gnd_b) * $signed(gnd_dy_g2);
        gnd_lift_g3   <= {gnd_dz_g2[COORD_W-1], gnd_dz_g2} - {gnd_h[FIELD_W-1], gnd_h};
        gnd_tol_g3    <= gnd_tol_g2;
        gnd_window_g3 <= gnd_window_g2;
    end

    // Sum the two products exactly
    always @(posedge clk) begin
        gnd_sum_g4    <= $signed({gnd_pa_g3[TILT_PROD_W-1], gnd_pa_g3}) + $signed({gnd_pb_g3[TILT_PROD_W-1], gnd_pb_g3});
        gnd_lift_g4   <= gnd_lift_g3;
        gnd_tol_g4    <= gnd_tol_g3;
        gnd_window_g4 <= gnd_window_g3;
    end

    // Round the tilt
    assign gnd_tilt_full = (gnd_sum_g4 + TILT_HALF) >>> FRAC;

    always @(posedge clk) begin
        gnd_tilt_g5   <= gnd_tilt_full[TILT_W-1:0];
        gnd_lift_g5   <= gnd_lift_g4;
        gnd_tol_g5    <= gnd_tol_g4;
        gnd_window_g5 <= gnd_window_g4;
    end

    // Form the height residual, its magnitude and the band test
    always @(posedge clk) begin
        gnd_err_g6     <= {{(ERR_W - LIFT_W) {gnd_lift_g5[LIFT_W-1]}}, gnd_lift_g5}
            - {gnd_tilt_g5[TILT_W-1], gnd_tilt_g5};
        gnd_tol_g6     <= gnd_tol_g5;
        gnd_window_g6  <= gnd_window_g5;
        gnd_mag_g7     <= gnd_err_g6[ERR_W-1] ? ({ERR_W{1'b0}} - gnd_err_g6) : gnd_err_g6;
        gnd_tol_g7     <= gnd_tol_g6;
        gnd_window_g7  <= gnd_window_g6;
        gnd_on_road_g8 <= gnd_window_g7 && (gnd_mag_g7 <= {{(ERR_W - TOL_W) {1'b0}}, gnd_tol_g7});
    end

    assign lab_on_road = gnd_on_road_g8;

endmodule
