// Fusion micro-programs

module hem_fusion_program (
    fus_pc,
    fus_instr
);

    `include "hem_fusion_program.vh"

    input wire [FUS_PC_W-1:0] fus_pc;
    output reg [FUS_INSTR_W-1:0] fus_instr;

    // Build one instruction word
    // The indices are small literals, so only their low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    function [FUS_INSTR_W-1:0] instr;
        input [FUS_UNIT_W-1:0] unit;
        input [FUS_KIND_W-1:0] kind_a;
        input integer index_a;
        input [FUS_KIND_W-1:0] kind_b;
        input integer index_b;
        input [FUS_KIND_W-1:0] kind_dst;
        input integer index_dst;
        input [FUS_FLAGS_W-1:0] flags;
        begin
            instr = {
                unit,
                kind_a,
                index_a[FUS_INDEX_W-1:0],
                kind_b,
                index_b[FUS_INDEX_W-1:0],
                kind_dst,
                index_dst[FUS_INDEX_W-1:0],
                flags
            };
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Programs
    // Contribution of sensor t, temporaries in bank 1: lever terms a = -Y D, b = Z D, c = X D and
    // d = -X D, then the products and pair sums of the coupled entries, then the rotation rows.
    // Entry numbers follow the solve's upper triangle, 15 to 19 the information vector.
    // Monitor of sensor s, temporaries in its own bank: the prediction from the solve without
    // s, its squared length, the dot and cross products with the measurement, and the angle.
    // The prediction's vz row is formed beside it into entry 10 for the calibration reference.
    // Dependence on a failed rate k, temporaries in the reject bank: 2^-4 A[k][k] into entry 0,
    // then for the four other states i in turn the products P[i][j] A[j][k] into entries 4 i' + 1
    // to 4 i' + 4, their ascending sum, its square and the square times A[i][i] into 4 i' + 3.
    always @(*) begin
        case (fus_pc)
            8'd0:    fus_instr = instr(U_CIN, K_FIX, 0, K_FIX, 0, K_ACC, 0, F_NONE);
            8'd1:    fus_instr = instr(U_CIN, K_FIX, 1, K_FIX, 0, K_ACC, 1, F_NONE);
            8'd2:    fus_instr = instr(U_CIN, K_FIX, 2, K_FIX, 0, K_ACC, 2, F_NONE);
            8'd3:    fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 0, K_ACC, 3, F_NEG | F_WAIT);
            8'd4:    fus_instr = instr(U_MUL, K_ACC, 2, K_MISC, 0, K_ACC, 4, F_NONE);
            8'd5:    fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 5, F_NONE);
            8'd6:    fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 6, F_NEG);
            8'd7:    fus_instr = instr(U_MUL, K_CS, 0, K_ACC, 3, K_ACC, 7, F_WAIT);
            8'd8:    fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 5, K_ACC, 8, F_NONE);
            8'd9:    fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 3, K_ACC, 9, F_NONE);
            8'd10:   fus_instr = instr(U_MUL, K_CS, 5, K_ACC, 5, K_ACC, 10, F_NONE);
            8'd11:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 3, K_ACC, 11, F_NONE);
            8'd12:   fus_instr = instr(U_MUL, K_CS, 6, K_ACC, 5, K_ACC, 12, F_NONE);
            8'd13:   fus_instr = instr(U_MUL, K_CS, 0, K_ACC, 4, K_ACC, 13, F_NONE);
            8'd14:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 6, K_ACC, 14, F_NONE);
            8'd15:   fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 4, K_ACC, 15, F_NONE);
            8'd16:   fus_instr = instr(U_MUL, K_CS, 6, K_ACC, 6, K_ACC, 16, F_NONE);
            8'd17:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 4, K_ACC, 17, F_NONE);
            8'd18:   fus_instr = instr(U_MUL, K_CS, 9, K_ACC, 6, K_ACC, 18, F_NONE);
            8'd19:   fus_instr = instr(U_MUL, K_CS, 15, K_ACC, 3, K_ACC, 19, F_NONE);
            8'd20:   fus_instr = instr(U_MUL, K_CS, 16, K_ACC, 5, K_ACC, 0, F_NONE);
            8'd21:   fus_instr = instr(U_MUL, K_CS, 15, K_ACC, 4, K_ACC, 1, F_NONE);
            8'd22:   fus_instr = instr(U_MUL, K_CS, 17, K_ACC, 6, K_ACC, 2, F_NONE);
            8'd23:   fus_instr = instr(U_ADD, K_ACC, 7, K_ACC, 8, K_CS, 3, F_WAIT);
            8'd24:   fus_instr = instr(U_ADD, K_ACC, 9, K_ACC, 10, K_CS, 7, F_NONE);
            8'd25:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 12, K_CS, 10, F_NONE);
            8'd26:   fus_instr = instr(U_ADD, K_ACC, 13, K_ACC, 14, K_CS, 4, F_NONE);
            8'd27:   fus_instr = instr(U_ADD, K_ACC, 15, K_ACC, 16, K_CS, 8, F_NONE);
            8'd28:   fus_instr = instr(U_ADD, K_ACC, 17, K_ACC, 18, K_CS, 11, F_NONE);
            8'd29:   fus_instr = instr(U_ADD, K_ACC, 19, K_ACC, 0, K_CS, 18, F_NONE);
            8'd30:   fus_instr = instr(U_ADD, K_ACC, 1, K_ACC, 2, K_CS, 19, F_NONE);
            8'd31:   fus_instr = instr(U_MUL, K_ACC, 3, K_CS, 3, K_ACC, 7, F_WAIT);
            8'd32:   fus_instr = instr(U_MUL, K_ACC, 5, K_CS, 7, K_ACC, 8, F_NONE);
            8'd33:   fus_instr = instr(U_MUL, K_ACC, 3, K_CS, 4, K_ACC, 9, F_NONE);
            8'd34:   fus_instr = instr(U_MUL, K_ACC, 5, K_CS, 8, K_ACC, 10, F_NONE);
            8'd35:   fus_instr = instr(U_MUL, K_ACC, 4, K_CS, 4, K_ACC, 11, F_NONE);
            8'd36:   fus_instr = instr(U_MUL, K_ACC, 6, K_CS, 11, K_ACC, 12, F_NONE);
            8'd37:   fus_instr = instr(U_ADD, K_ACC, 7, K_ACC, 8, K_CS, 12, F_WAIT);
            8'd38:   fus_instr = instr(U_ADD, K_ACC, 9, K_ACC, 10, K_CS, 13, F_NONE);
            8'd39:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 12, K_CS, 14, F_LAST);
            // Fallback twist and the monitor's speed floor
            8'd40:   fus_instr = instr(U_CIN, K_FIX, 6, K_FIX, 0, K_MISC, 3, F_NONE);
            8'd41:   fus_instr = instr(U_CIN, K_FIX, 7, K_FIX, 0, K_MISC, 4, F_NONE);
            8'd42:   fus_instr = instr(U_CIN, K_FIX, 5, K_FIX, 0, K_MISC, 2, F_LAST);
            // Twist words, then covariance words
            8'd43:   fus_instr = instr(U_COUT, K_X, 0, K_X, 0, K_OUT, 0, F_NONE);
            8'd44:   fus_instr = instr(U_COUT, K_X, 1, K_X, 0, K_OUT, 1, F_NONE);
            8'd45:   fus_instr = instr(U_COUT, K_X, 2, K_X, 0, K_OUT, 2, F_NONE);
            8'd46:   fus_instr = instr(U_COUT, K_X, 3, K_X, 0, K_OUT, 3, F_NONE);
            8'd47:   fus_instr = instr(U_COUT, K_X, 4, K_X, 0, K_OUT, 4, F_NONE);
            8'd48:   fus_instr = instr(U_COUT, K_P, 0, K_X, 0, K_OUT, 5, F_NONE);
            8'd49:   fus_instr = instr(U_COUT, K_P, 1, K_X, 0, K_OUT, 6, F_NONE);
            8'd50:   fus_instr = instr(U_COUT, K_P, 2, K_X, 0, K_OUT, 7, F_NONE);
            8'd51:   fus_instr = instr(U_COUT, K_P, 3, K_X, 0, K_OUT, 8, F_NONE);
            8'd52:   fus_instr = instr(U_COUT, K_P, 4, K_X, 0, K_OUT, 9, F_NONE);
            8'd53:   fus_instr = instr(U_COUT, K_P, 5, K_X, 0, K_OUT, 10, F_NONE);
            8'd54:   fus_instr = instr(U_COUT, K_P, 6, K_X, 0, K_OUT, 11, F_NONE);
            8'd55:   fus_instr = instr(U_COUT, K_P, 7, K_X, 0, K_OUT, 12, F_NONE);
            8'd56:   fus_instr = instr(U_COUT, K_P, 8, K_X, 0, K_OUT, 13, F_NONE);
            8'd57:   fus_instr = instr(U_COUT, K_P, 9, K_X, 0, K_OUT, 14, F_NONE);
            8'd58:   fus_instr = instr(U_COUT, K_P, 10, K_X, 0, K_OUT, 15, F_NONE);
            8'd59:   fus_instr = instr(U_COUT, K_P, 11, K_X, 0, K_OUT, 16, F_NONE);
            8'd60:   fus_instr = instr(U_COUT, K_P, 12, K_X, 0, K_OUT, 17, F_NONE);
            8'd61:   fus_instr = instr(U_COUT, K_P, 13, K_X, 0, K_OUT, 18, F_NONE);
            8'd62:   fus_instr = instr(U_COUT, K_P, 14, K_X, 0, K_OUT, 19, F_LAST);
            // Prediction of sensor s from the other sensors
            8'd63:   fus_instr = instr(U_CIN, K_FIX, 0, K_FIX, 0, K_ACC, 0, F_NONE);
            8'd64:   fus_instr = instr(U_CIN, K_FIX, 1, K_FIX, 0, K_ACC, 1, F_NONE);
            8'd65:   fus_instr = instr(U_CIN, K_FIX, 2, K_FIX, 0, K_ACC, 2, F_NONE);
            8'd66:   fus_instr = instr(U_CIN, K_FIX, 3, K_FIX, 0, K_ACC, 3, F_NONE);
            8'd67:   fus_instr = instr(U_CIN, K_FIX, 4, K_FIX, 0, K_ACC, 4, F_NONE);
            8'd68:   fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 0, K_ACC, 5, F_NEG | F_WAIT);
            8'd69:   fus_instr = instr(U_MUL, K_ACC, 2, K_MISC, 0, K_ACC, 6, F_NONE);
            8'd70:   fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 7, F_NONE);
            8'd71:   fus_instr = instr(U_MUL, K_ACC, 5, K_X, 3, K_ACC, 8, F_WAIT);
            8'd72:   fus_instr = instr(U_MUL, K_ACC, 6, K_X, 4, K_ACC, 9, F_NONE);
            8'd73:   fus_instr = instr(U_MUL, K_ACC, 7, K_X, 3, K_ACC, 10, F_NONE);
            8'd74:   fus_instr = instr(U_MUL, K_ACC, 7, K_X, 4, K_ACC, 19, F_NEG);
            8'd75:   fus_instr = instr(U_ADD, K_X, 0, K_ACC, 8, K_ACC, 11, F_WAIT);
            8'd76:   fus_instr = instr(U_ADD, K_X, 1, K_ACC, 10, K_ACC, 12, F_NONE);
            8'd77:   fus_instr = instr(U_ADD, K_X, 2, K_ACC, 19, K_ACC, 10, F_NONE);
            8'd78:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 9, K_ACC, 11, F_WAIT);
            8'd79:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 11, K_ACC, 13, F_WAIT);
            8'd80:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 12, K_ACC, 14, F_NONE);
            8'd81:   fus_instr = instr(U_MUL, K_MISC, 2, K_MISC, 2, K_ACC, 15, F_NONE);
            8'd82:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 3, K_ACC, 16, F_NONE);
            8'd83:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 4, K_ACC, 17, F_NONE);
            8'd84:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 4, K_ACC, 18, F_NONE);
            8'd85:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 3, K_ACC, 19, F_NONE);
            8'd86:   fus_instr = instr(U_ADD, K_ACC, 13, K_ACC, 14, K_ACC, 13, F_WAIT);
            8'd87:   fus_instr = instr(U_ADD, K_ACC, 16, K_ACC, 17, K_ACC, 16, F_NONE);
            8'd88:   fus_instr = instr(U_SUB, K_ACC, 18, K_ACC, 19, K_ACC, 18, F_LAST);
            // Angle between prediction and measurement
            8'd89:   fus_instr = instr(U_RECIP, K_ACC, 16, K_ACC, 0, K_ACC, 0, F_WAIT);
            8'd90:   fus_instr = instr(U_MUL, K_ACC, 18, K_ACC, 0, K_ACC, 1, F_WAIT);
            8'd91:   fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 1, K_ACC, 2, F_WAIT);
            8'd92:   fus_instr = instr(U_COUT, K_ACC, 2, K_ACC, 0, K_OUT, 20, F_WAIT | F_LAST);
            // Dependence of vx, vy, vz and pitch rate on a failed yaw rate
            8'd93:   fus_instr = instr(U_MUL, K_ACC, 12, K_MISC, 5, K_REJ, 0, F_NONE);
            8'd94:   fus_instr = instr(U_MUL, K_P, 0, K_ACC, 3, K_REJ, 1, F_NONE);
            8'd95:   fus_instr = instr(U_MUL, K_P, 1, K_ACC, 7, K_REJ, 2, F_NONE);
            8'd96:   fus_instr = instr(U_MUL, K_P, 2, K_ACC, 10, K_REJ, 3, F_NONE);
            8'd97:   fus_instr = instr(U_MUL, K_P, 4, K_ACC, 13, K_REJ, 4, F_NONE);
            8'd98:   fus_instr = instr(U_MUL, K_P, 1, K_ACC, 3, K_REJ, 5, F_NONE);
            8'd99:   fus_instr = instr(U_MUL, K_P, 5, K_ACC, 7, K_REJ, 6, F_NONE);
            8'd100:  fus_instr = instr(U_MUL, K_P, 6, K_ACC, 10, K_REJ, 7, F_NONE);
            8'd101:  fus_instr = instr(U_MUL, K_P, 8, K_ACC, 13, K_REJ, 8, F_NONE);
            8'd102:  fus_instr = instr(U_MUL, K_P, 2, K_ACC, 3, K_REJ, 9, F_NONE);
            8'd103:  fus_instr = instr(U_MUL, K_P, 6, K_ACC, 7, K_REJ, 10, F_NONE);
            8'd104:  fus_instr = instr(U_MUL, K_P, 9, K_ACC, 10, K_REJ, 11, F_NONE);
            8'd105:  fus_instr = instr(U_MUL, K_P, 11, K_ACC, 13, K_REJ, 12, F_NONE);
            8'd106:  fus_instr = instr(U_MUL, K_P, 4, K_ACC, 3, K_REJ, 13, F_NONE);
            8'd107:  fus_instr = instr(U_MUL, K_P, 8, K_ACC, 7, K_REJ, 14, F_NONE);
            8'd108:  fus_instr = instr(U_MUL, K_P, 11, K_ACC, 10, K_REJ, 15, F_NONE);
            8'd109:  fus_instr = instr(U_MUL, K_P, 14, K_ACC, 13, K_REJ, 16, F_NONE);
            8'd110:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 2, K_REJ, 1, F_WAIT);
            8'd111:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 6, K_REJ, 5, F_NONE);
            8'd112:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 10, K_REJ, 9, F_NONE);
            8'd113:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 14, K_REJ, 13, F_NONE);
            8'd114:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 3, K_REJ, 1, F_WAIT);
            8'd115:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 7, K_REJ, 5, F_NONE);
            8'd116:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 11, K_REJ, 9, F_NONE);
            8'd117:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 15, K_REJ, 13, F_NONE);
            8'd118:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 4, K_REJ, 1, F_WAIT);
            8'd119:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 8, K_REJ, 5, F_NONE);
            8'd120:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 12, K_REJ, 9, F_NONE);
            8'd121:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 16, K_REJ, 13, F_NONE);
            8'd122:  fus_instr = instr(U_MUL, K_REJ, 1, K_REJ, 1, K_REJ, 2, F_WAIT);
            8'd123:  fus_instr = instr(U_MUL, K_REJ, 5, K_REJ, 5, K_REJ, 6, F_NONE);
            8'd124:  fus_instr = instr(U_MUL, K_REJ, 9, K_REJ, 9, K_REJ, 10, F_NONE);
            8'd125:  fus_instr = instr(U_MUL, K_REJ, 13, K_REJ, 13, K_REJ, 14, F_NONE);
            8'd126:  fus_instr = instr(U_MUL, K_REJ, 2, K_ACC, 0, K_REJ, 3, F_WAIT);
            8'd127:  fus_instr = instr(U_MUL, K_REJ, 6, K_ACC, 5, K_REJ, 7, F_NONE);
            8'd128:  fus_instr = instr(U_MUL, K_REJ, 10, K_ACC, 9, K_REJ, 11, F_NONE);
            8'd129:  fus_instr = instr(U_MUL, K_REJ, 14, K_ACC, 14, K_REJ, 15, F_LAST);
            // Dependence of vx, vy, vz and yaw rate on a failed pitch rate
            8'd130:  fus_instr = instr(U_MUL, K_ACC, 14, K_MISC, 5, K_REJ, 0, F_NONE);
            8'd131:  fus_instr = instr(U_MUL, K_P, 0, K_ACC, 4, K_REJ, 1, F_NONE);
            8'd132:  fus_instr = instr(U_MUL, K_P, 1, K_ACC, 8, K_REJ, 2, F_NONE);
            8'd133:  fus_instr = instr(U_MUL, K_P, 2, K_ACC, 11, K_REJ, 3, F_NONE);
            8'd134:  fus_instr = instr(U_MUL, K_P, 3, K_ACC, 13, K_REJ, 4, F_NONE);
            8'd135:  fus_instr = instr(U_MUL, K_P, 1, K_ACC, 4, K_REJ, 5, F_NONE);
            8'd136:  fus_instr = instr(U_MUL, K_P, 5, K_ACC, 8, K_REJ, 6, F_NONE);
            8'd137:  fus_instr = instr(U_MUL, K_P, 6, K_ACC, 11, K_REJ, 7, F_NONE);
            8'd138:  fus_instr = instr(U_MUL, K_P, 7, K_ACC, 13, K_REJ, 8, F_NONE);
            8'd139:  fus_instr = instr(U_MUL, K_P, 2, K_ACC, 4, K_REJ, 9, F_NONE);
            8'd140:  fus_instr = instr(U_MUL, K_P, 6, K_ACC, 8, K_REJ, 10, F_NONE);
            8'd141:  fus_instr = instr(U_MUL, K_P, 9, K_ACC, 11, K_REJ, 11, F_NONE);
            8'd142:  fus_instr = instr(U_MUL, K_P, 10, K_ACC, 13, K_REJ, 12, F_NONE);
            8'd143:  fus_instr = instr(U_MUL, K_P, 3, K_ACC, 4, K_REJ, 13, F_NONE);
            8'd144:  fus_instr = instr(U_MUL, K_P, 7, K_ACC, 8, K_REJ, 14, F_NONE);
            8'd145:  fus_instr = instr(U_MUL, K_P, 10, K_ACC, 11, K_REJ, 15, F_NONE);
            8'd146:  fus_instr = instr(U_MUL, K_P, 12, K_ACC, 13, K_REJ, 16, F_NONE);
            8'd147:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 2, K_REJ, 1, F_WAIT);
            8'd148:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 6, K_REJ, 5, F_NONE);
            8'd149:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 10, K_REJ, 9, F_NONE);
            8'd150:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 14, K_REJ, 13, F_NONE);
            8'd151:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 3, K_REJ, 1, F_WAIT);
            8'd152:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 7, K_REJ, 5, F_NONE);
            8'd153:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 11, K_REJ, 9, F_NONE);
            8'd154:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 15, K_REJ, 13, F_NONE);
            8'd155:  fus_instr = instr(U_ADD, K_REJ, 1, K_REJ, 4, K_REJ, 1, F_WAIT);
            8'd156:  fus_instr = instr(U_ADD, K_REJ, 5, K_REJ, 8, K_REJ, 5, F_NONE);
            8'd157:  fus_instr = instr(U_ADD, K_REJ, 9, K_REJ, 12, K_REJ, 9, F_NONE);
            8'd158:  fus_instr = instr(U_ADD, K_REJ, 13, K_REJ, 16, K_REJ, 13, F_NONE);
            8'd159:  fus_instr = instr(U_MUL, K_REJ, 1, K_REJ, 1, K_REJ, 2, F_WAIT);
            8'd160:  fus_instr = instr(U_MUL, K_REJ, 5, K_REJ, 5, K_REJ, 6, F_NONE);
            8'd161:  fus_instr = instr(U_MUL, K_REJ, 9, K_REJ, 9, K_REJ, 10, F_NONE);
            8'd162:  fus_instr = instr(U_MUL, K_REJ, 13, K_REJ, 13, K_REJ, 14, F_NONE);
            8'd163:  fus_instr = instr(U_MUL, K_REJ, 2, K_ACC, 0, K_REJ, 3, F_WAIT);
            8'd164:  fus_instr = instr(U_MUL, K_REJ, 6, K_ACC, 5, K_REJ, 7, F_NONE);
            8'd165:  fus_instr = instr(U_MUL, K_REJ, 10, K_ACC, 9, K_REJ, 11, F_NONE);
            8'd166:  fus_instr = instr(U_MUL, K_REJ, 14, K_ACC, 12, K_REJ, 15, F_LAST);
            // Velocity of candidate s from the twist and the turned test against its own velocity
            8'd167:  fus_instr = instr(U_CIN, K_FIX, 0, K_FIX, 0, K_ACC, 0, F_NONE);
            8'd168:  fus_instr = instr(U_CIN, K_FIX, 1, K_FIX, 0, K_ACC, 1, F_NONE);
            8'd169:  fus_instr = instr(U_CIN, K_FIX, 2, K_FIX, 0, K_ACC, 2, F_NONE);
            8'd170:  fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 0, K_ACC, 5, F_NEG | F_WAIT);
            8'd171:  fus_instr = instr(U_MUL, K_ACC, 2, K_MISC, 0, K_ACC, 6, F_NONE);
            8'd172:  fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 7, F_NONE);
            8'd173:  fus_instr = instr(U_CIN, K_FIX, 3, K_FIX, 0, K_ACC, 3, F_NONE);
            8'd174:  fus_instr = instr(U_CIN, K_FIX, 4, K_FIX, 0, K_ACC, 4, F_NONE);
            8'd175:  fus_instr = instr(U_CIN, K_FIX, 8, K_FIX, 0, K_ACC, 14, F_NONE);
            8'd176:  fus_instr = instr(U_MUL, K_ACC, 5, K_X, 3, K_ACC, 8, F_WAIT);
            8'd177:  fus_instr = instr(U_MUL, K_ACC, 6, K_X, 4, K_ACC, 9, F_NONE);
            8'd178:  fus_instr = instr(U_MUL, K_ACC, 7, K_X, 3, K_ACC, 10, F_NONE);
            8'd179:  fus_instr = instr(U_MUL, K_ACC, 7, K_X, 4, K_ACC, 19, F_NEG);
            8'd180:  fus_instr = instr(U_ADD, K_X, 0, K_ACC, 8, K_ACC, 11, F_WAIT);
            8'd181:  fus_instr = instr(U_ADD, K_X, 1, K_ACC, 10, K_ACC, 12, F_NONE);
            8'd182:  fus_instr = instr(U_ADD, K_X, 2, K_ACC, 19, K_ACC, 13, F_NONE);
            8'd183:  fus_instr = instr(U_MUL, K_ACC, 3, K_ACC, 3, K_ACC, 15, F_NONE);
            8'd184:  fus_instr = instr(U_MUL, K_ACC, 4, K_ACC, 4, K_ACC, 16, F_NONE);
            8'd185:  fus_instr = instr(U_MUL, K_ACC, 14, K_ACC, 14, K_ACC, 18, F_NONE);
            8'd186:  fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 9, K_ACC, 11, F_WAIT);
            8'd187:  fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 12, K_ACC, 17, F_NONE);
            8'd188:  fus_instr = instr(U_ADD, K_ACC, 15, K_ACC, 16, K_ACC, 0, F_NONE);
            8'd189:  fus_instr = instr(U_COUT, K_ACC, 12, K_ACC, 0, K_OUT, 22, F_NONE);
            8'd190:  fus_instr = instr(U_COUT, K_ACC, 13, K_ACC, 0, K_OUT, 23, F_NONE);
            8'd191:  fus_instr = instr(U_MUL, K_ACC, 3, K_ACC, 11, K_ACC, 5, F_WAIT);
            8'd192:  fus_instr = instr(U_MUL, K_ACC, 4, K_ACC, 12, K_ACC, 6, F_NONE);
            8'd193:  fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 4, K_ACC, 7, F_NONE);
            8'd194:  fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 3, K_ACC, 8, F_NONE);
            8'd195:  fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 11, K_ACC, 9, F_NONE);
            8'd196:  fus_instr = instr(U_COUT, K_ACC, 11, K_ACC, 0, K_OUT, 21, F_NONE);
            8'd197:  fus_instr = instr(U_ADD, K_ACC, 5, K_ACC, 6, K_ACC, 1, F_WAIT);
            8'd198:  fus_instr = instr(U_SUB, K_ACC, 7, K_ACC, 8, K_ACC, 2, F_NONE);
            8'd199:  fus_instr = instr(U_ADD, K_ACC, 9, K_ACC, 17, K_ACC, 10, F_NONE);
            8'd200:  fus_instr = instr(U_SUB, K_ACC, 0, K_ACC, 10, K_ACC, 19, F_WAIT);
            8'd201:  fus_instr = instr(U_MUL, K_ACC, 0, K_ACC, 10, K_ACC, 5, F_NONE);
            8'd202:  fus_instr = instr(U_ADD, K_ACC, 0, K_ACC, 10, K_ACC, 6, F_NONE);
            8'd203:  fus_instr = instr(U_MUL, K_ACC, 2, K_ACC, 2, K_ACC, 7, F_NONE);
            8'd204:  fus_instr = instr(U_MUL, K_ACC, 19, K_ACC, 19, K_ACC, 8, F_WAIT);
            8'd205:  fus_instr = instr(U_MUL, K_ACC, 5, K_MISC, 6, K_ACC, 9, F_NONE);
            8'd206:  fus_instr = instr(U_MUL, K_ACC, 18, K_ACC, 6, K_ACC, 15, F_LAST);
            default: fus_instr = instr(U_NONE, K_ACC, 0, K_ACC, 0, K_ACC, 0, F_LAST);
        endcase
    end

endmodule
