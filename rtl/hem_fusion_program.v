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
    always @(*) begin
        case (fus_pc)
            7'd0:    fus_instr = instr(U_CIN, K_FIX, 0, K_FIX, 0, K_ACC, 0, F_NONE);
            7'd1:    fus_instr = instr(U_CIN, K_FIX, 1, K_FIX, 0, K_ACC, 1, F_NONE);
            7'd2:    fus_instr = instr(U_CIN, K_FIX, 2, K_FIX, 0, K_ACC, 2, F_NONE);
            7'd3:    fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 0, K_ACC, 3, F_NEG | F_WAIT);
            7'd4:    fus_instr = instr(U_MUL, K_ACC, 2, K_MISC, 0, K_ACC, 4, F_NONE);
            7'd5:    fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 5, F_NONE);
            7'd6:    fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 6, F_NEG);
            7'd7:    fus_instr = instr(U_MUL, K_CS, 0, K_ACC, 3, K_ACC, 7, F_WAIT);
            7'd8:    fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 5, K_ACC, 8, F_NONE);
            7'd9:    fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 3, K_ACC, 9, F_NONE);
            7'd10:   fus_instr = instr(U_MUL, K_CS, 5, K_ACC, 5, K_ACC, 10, F_NONE);
            7'd11:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 3, K_ACC, 11, F_NONE);
            7'd12:   fus_instr = instr(U_MUL, K_CS, 6, K_ACC, 5, K_ACC, 12, F_NONE);
            7'd13:   fus_instr = instr(U_MUL, K_CS, 0, K_ACC, 4, K_ACC, 13, F_NONE);
            7'd14:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 6, K_ACC, 14, F_NONE);
            7'd15:   fus_instr = instr(U_MUL, K_CS, 1, K_ACC, 4, K_ACC, 15, F_NONE);
            7'd16:   fus_instr = instr(U_MUL, K_CS, 6, K_ACC, 6, K_ACC, 16, F_NONE);
            7'd17:   fus_instr = instr(U_MUL, K_CS, 2, K_ACC, 4, K_ACC, 17, F_NONE);
            7'd18:   fus_instr = instr(U_MUL, K_CS, 9, K_ACC, 6, K_ACC, 18, F_NONE);
            7'd19:   fus_instr = instr(U_MUL, K_CS, 15, K_ACC, 3, K_ACC, 19, F_NONE);
            7'd20:   fus_instr = instr(U_MUL, K_CS, 16, K_ACC, 5, K_ACC, 0, F_NONE);
            7'd21:   fus_instr = instr(U_MUL, K_CS, 15, K_ACC, 4, K_ACC, 1, F_NONE);
            7'd22:   fus_instr = instr(U_MUL, K_CS, 17, K_ACC, 6, K_ACC, 2, F_NONE);
            7'd23:   fus_instr = instr(U_ADD, K_ACC, 7, K_ACC, 8, K_CS, 3, F_WAIT);
            7'd24:   fus_instr = instr(U_ADD, K_ACC, 9, K_ACC, 10, K_CS, 7, F_NONE);
            7'd25:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 12, K_CS, 10, F_NONE);
            7'd26:   fus_instr = instr(U_ADD, K_ACC, 13, K_ACC, 14, K_CS, 4, F_NONE);
            7'd27:   fus_instr = instr(U_ADD, K_ACC, 15, K_ACC, 16, K_CS, 8, F_NONE);
            7'd28:   fus_instr = instr(U_ADD, K_ACC, 17, K_ACC, 18, K_CS, 11, F_NONE);
            7'd29:   fus_instr = instr(U_ADD, K_ACC, 19, K_ACC, 0, K_CS, 18, F_NONE);
            7'd30:   fus_instr = instr(U_ADD, K_ACC, 1, K_ACC, 2, K_CS, 19, F_NONE);
            7'd31:   fus_instr = instr(U_MUL, K_ACC, 3, K_CS, 3, K_ACC, 7, F_WAIT);
            7'd32:   fus_instr = instr(U_MUL, K_ACC, 5, K_CS, 7, K_ACC, 8, F_NONE);
            7'd33:   fus_instr = instr(U_MUL, K_ACC, 3, K_CS, 4, K_ACC, 9, F_NONE);
            7'd34:   fus_instr = instr(U_MUL, K_ACC, 5, K_CS, 8, K_ACC, 10, F_NONE);
            7'd35:   fus_instr = instr(U_MUL, K_ACC, 4, K_CS, 4, K_ACC, 11, F_NONE);
            7'd36:   fus_instr = instr(U_MUL, K_ACC, 6, K_CS, 11, K_ACC, 12, F_NONE);
            7'd37:   fus_instr = instr(U_ADD, K_ACC, 7, K_ACC, 8, K_CS, 12, F_WAIT);
            7'd38:   fus_instr = instr(U_ADD, K_ACC, 9, K_ACC, 10, K_CS, 13, F_NONE);
            7'd39:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 12, K_CS, 14, F_LAST);
            // Fallback twist and the monitor's speed floor
            7'd40:   fus_instr = instr(U_CIN, K_FIX, 6, K_FIX, 0, K_MISC, 3, F_NONE);
            7'd41:   fus_instr = instr(U_CIN, K_FIX, 7, K_FIX, 0, K_MISC, 4, F_NONE);
            7'd42:   fus_instr = instr(U_CIN, K_FIX, 5, K_FIX, 0, K_MISC, 2, F_LAST);
            // Twist words, then covariance words
            7'd43:   fus_instr = instr(U_COUT, K_X, 0, K_X, 0, K_OUT, 0, F_NONE);
            7'd44:   fus_instr = instr(U_COUT, K_X, 1, K_X, 0, K_OUT, 1, F_NONE);
            7'd45:   fus_instr = instr(U_COUT, K_X, 2, K_X, 0, K_OUT, 2, F_NONE);
            7'd46:   fus_instr = instr(U_COUT, K_X, 3, K_X, 0, K_OUT, 3, F_NONE);
            7'd47:   fus_instr = instr(U_COUT, K_X, 4, K_X, 0, K_OUT, 4, F_NONE);
            7'd48:   fus_instr = instr(U_COUT, K_P, 0, K_X, 0, K_OUT, 5, F_NONE);
            7'd49:   fus_instr = instr(U_COUT, K_P, 1, K_X, 0, K_OUT, 6, F_NONE);
            7'd50:   fus_instr = instr(U_COUT, K_P, 2, K_X, 0, K_OUT, 7, F_NONE);
            7'd51:   fus_instr = instr(U_COUT, K_P, 3, K_X, 0, K_OUT, 8, F_NONE);
            7'd52:   fus_instr = instr(U_COUT, K_P, 4, K_X, 0, K_OUT, 9, F_NONE);
            7'd53:   fus_instr = instr(U_COUT, K_P, 5, K_X, 0, K_OUT, 10, F_NONE);
            7'd54:   fus_instr = instr(U_COUT, K_P, 6, K_X, 0, K_OUT, 11, F_NONE);
            7'd55:   fus_instr = instr(U_COUT, K_P, 7, K_X, 0, K_OUT, 12, F_NONE);
            7'd56:   fus_instr = instr(U_COUT, K_P, 8, K_X, 0, K_OUT, 13, F_NONE);
            7'd57:   fus_instr = instr(U_COUT, K_P, 9, K_X, 0, K_OUT, 14, F_NONE);
            7'd58:   fus_instr = instr(U_COUT, K_P, 10, K_X, 0, K_OUT, 15, F_NONE);
            7'd59:   fus_instr = instr(U_COUT, K_P, 11, K_X, 0, K_OUT, 16, F_NONE);
            7'd60:   fus_instr = instr(U_COUT, K_P, 12, K_X, 0, K_OUT, 17, F_NONE);
            7'd61:   fus_instr = instr(U_COUT, K_P, 13, K_X, 0, K_OUT, 18, F_NONE);
            7'd62:   fus_instr = instr(U_COUT, K_P, 14, K_X, 0, K_OUT, 19, F_LAST);
            // Prediction of sensor s from the other sensors
            7'd63:   fus_instr = instr(U_CIN, K_FIX, 0, K_FIX, 0, K_ACC, 0, F_NONE);
            7'd64:   fus_instr = instr(U_CIN, K_FIX, 1, K_FIX, 0, K_ACC, 1, F_NONE);
            7'd65:   fus_instr = instr(U_CIN, K_FIX, 2, K_FIX, 0, K_ACC, 2, F_NONE);
            7'd66:   fus_instr = instr(U_CIN, K_FIX, 3, K_FIX, 0, K_ACC, 3, F_NONE);
            7'd67:   fus_instr = instr(U_CIN, K_FIX, 4, K_FIX, 0, K_ACC, 4, F_NONE);
            7'd68:   fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 0, K_ACC, 5, F_NEG | F_WAIT);
            7'd69:   fus_instr = instr(U_MUL, K_ACC, 2, K_MISC, 0, K_ACC, 6, F_NONE);
            7'd70:   fus_instr = instr(U_MUL, K_ACC, 0, K_MISC, 0, K_ACC, 7, F_NONE);
            7'd71:   fus_instr = instr(U_MUL, K_ACC, 5, K_X, 3, K_ACC, 8, F_WAIT);
            7'd72:   fus_instr = instr(U_MUL, K_ACC, 6, K_X, 4, K_ACC, 9, F_NONE);
            7'd73:   fus_instr = instr(U_MUL, K_ACC, 7, K_X, 3, K_ACC, 10, F_NONE);
            7'd74:   fus_instr = instr(U_MUL, K_ACC, 7, K_X, 4, K_ACC, 19, F_NEG);
            7'd75:   fus_instr = instr(U_ADD, K_X, 0, K_ACC, 8, K_ACC, 11, F_WAIT);
            7'd76:   fus_instr = instr(U_ADD, K_X, 1, K_ACC, 10, K_ACC, 12, F_NONE);
            7'd77:   fus_instr = instr(U_ADD, K_X, 2, K_ACC, 19, K_ACC, 10, F_NONE);
            7'd78:   fus_instr = instr(U_ADD, K_ACC, 11, K_ACC, 9, K_ACC, 11, F_WAIT);
            7'd79:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 11, K_ACC, 13, F_WAIT);
            7'd80:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 12, K_ACC, 14, F_NONE);
            7'd81:   fus_instr = instr(U_MUL, K_MISC, 2, K_MISC, 2, K_ACC, 15, F_NONE);
            7'd82:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 3, K_ACC, 16, F_NONE);
            7'd83:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 4, K_ACC, 17, F_NONE);
            7'd84:   fus_instr = instr(U_MUL, K_ACC, 11, K_ACC, 4, K_ACC, 18, F_NONE);
            7'd85:   fus_instr = instr(U_MUL, K_ACC, 12, K_ACC, 3, K_ACC, 19, F_NONE);
            7'd86:   fus_instr = instr(U_ADD, K_ACC, 13, K_ACC, 14, K_ACC, 13, F_WAIT);
            7'd87:   fus_instr = instr(U_ADD, K_ACC, 16, K_ACC, 17, K_ACC, 16, F_NONE);
            7'd88:   fus_instr = instr(U_SUB, K_ACC, 18, K_ACC, 19, K_ACC, 18, F_LAST);
            // Angle between prediction and measurement
            7'd89:   fus_instr = instr(U_RECIP, K_ACC, 16, K_ACC, 0, K_ACC, 0, F_WAIT);
            7'd90:   fus_instr = instr(U_MUL, K_ACC, 18, K_ACC, 0, K_ACC, 1, F_WAIT);
            7'd91:   fus_instr = instr(U_MUL, K_ACC, 1, K_MISC, 1, K_ACC, 2, F_WAIT);
            7'd92:   fus_instr = instr(U_COUT, K_ACC, 2, K_ACC, 0, K_OUT, 20, F_WAIT | F_LAST);
            default: fus_instr = instr(U_NONE, K_ACC, 0, K_ACC, 0, K_ACC, 0, F_LAST);
        endcase
    end

endmodule
