// Newton reciprocal

module hem_recip (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_mant,
    out_valid,
    out_tag,
    out_recip
);

    parameter integer TAG_W = 1;

    localparam integer LATENCY = 10;
    localparam integer SEED_W = 11;
    localparam integer E0_W = 22;
    localparam integer E1_W = 22;
    localparam integer MANT_W = 32;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [TAG_W-1:0] in_tag;
    input wire [MANT_W-1:0] in_mant;
    output wire out_valid;
    output wire [TAG_W-1:0] out_tag;
    output wire [MANT_W-1:0] out_recip;

    // Seed of 2^10 / m for the upper seven fraction bits of m
    function [SEED_W-1:0] recip_seed;
        input [6:0] index;
        begin
            case (index)
                7'd0: recip_seed = 11'd1020;
                7'd1: recip_seed = 11'd1012;
                7'd2: recip_seed = 11'd1004;
                7'd3: recip_seed = 11'd997;
                7'd4: recip_seed = 11'd989;
                7'd5: recip_seed = 11'd982;
                7'd6: recip_seed = 11'd975;
                7'd7: recip_seed = 11'd967;
                7'd8: recip_seed = 11'd960;
                7'd9: recip_seed = 11'd953;
                7'd10: recip_seed = 11'd946;
                7'd11: recip_seed = 11'd940;
                7'd12: recip_seed = 11'd933;
                7'd13: recip_seed = 11'd926;
                7'd14: recip_seed = 11'd920;
                7'd15: recip_seed = 11'd913;
                7'd16: recip_seed = 11'd907;
                7'd17: recip_seed = 11'd901;
                7'd18: recip_seed = 11'd895;
                7'd19: recip_seed = 11'd889;
                7'd20: recip_seed = 11'd883;
                7'd21: recip_seed = 11'd877;
                7'd22: recip_seed = 11'd871;
                7'd23: recip_seed = 11'd865;
                7'd24: recip_seed = 11'd859;
                7'd25: recip_seed = 11'd854;
                7'd26: recip_seed = 11'd848;
                7'd27: recip_seed = 11'd843;
                7'd28: recip_seed = 11'd838;
                7'd29: recip_seed = 11'd832;
                7'd30: recip_seed = 11'd827;
                7'd31: recip_seed = 11'd822;
                7'd32: recip_seed = 11'd817;
                7'd33: recip_seed = 11'd812;
                7'd34: recip_seed = 11'd807;
                7'd35: recip_seed = 11'd802;
                7'd36: recip_seed = 11'd797;
                7'd37: recip_seed = 11'd792;
                7'd38: recip_seed = 11'd787;
                7'd39: recip_seed = 11'd783;
                7'd40: recip_seed = 11'd778;
                7'd41: recip_seed = 11'd773;
                7'd42: recip_seed = 11'd769;
                7'd43: recip_seed = 11'd764;
                7'd44: recip_seed = 11'd760;
                7'd45: recip_seed = 11'd755;
                7'd46: recip_seed = 11'd751;
                7'd47: recip_seed = 11'd747;
                7'd48: recip_seed = 11'd743;
                7'd49: recip_seed = 11'd738;
                7'd50: recip_seed = 11'd734;
                7'd51: recip_seed = 11'd730;
                7'd52: recip_seed = 11'd726;
                7'd53: recip_seed = 11'd722;
                7'd54: recip_seed = 11'd718;
                7'd55: recip_seed = 11'd714;
                7'd56: recip_seed = 11'd710;
                7'd57: recip_seed = 11'd707;
                7'd58: recip_seed = 11'd703;
                7'd59: recip_seed = 11'd699;
                7'd60: recip_seed = 11'd695;
                7'd61: recip_seed = 11'd692;
                7'd62: recip_seed = 11'd688;
                7'd63: recip_seed = 11'd684;
                7'd64: recip_seed = 11'd681;
                7'd65: recip_seed = 11'd677;
                7'd66: recip_seed = 11'd674;
                7'd67: recip_seed = 11'd670;
                7'd68: recip_seed = 11'd667;
                7'd69: recip_seed = 11'd664;
                7'd70: recip_seed = 11'd660;
                7'd71: recip_seed = 11'd657;
                7'd72: recip_seed = 11'd654;
                7'd73: recip_seed = 11'd650;
                7'd74: recip_seed = 11'd647;
                7'd75: recip_seed = 11'd644;
                7'd76: recip_seed = 11'd641;
                7'd77: recip_seed = 11'd638;
                7'd78: recip_seed = 11'd635;
                7'd79: recip_seed = 11'd632;
                7'd80: recip_seed = 11'd629;
                7'd81: recip_seed = 11'd626;
                7'd82: recip_seed = 11'd623;
                7'd83: recip_seed = 11'd620;
                7'd84: recip_seed = 11'd617;
                7'd85: recip_seed = 11'd614;
                7'd86: recip_seed = 11'd611;
                7'd87: recip_seed = 11'd608;
                7'd88: recip_seed = 11'd605;
                7'd89: recip_seed = 11'd603;
                7'd90: recip_seed = 11'd600;
                7'd91: recip_seed = 11'd597;
                7'd92: recip_seed = 11'd594;
                7'd93: recip_seed = 11'd592;
                7'd94: recip_seed = 11'd589;
                7'd95: recip_seed = 11'd586;
                7'd96: recip_seed = 11'd584;
                7'd97: recip_seed = 11'd581;
                7'd98: recip_seed = 11'd579;
                7'd99: recip_seed = 11'd576;
                7'd100: recip_seed = 11'd574;
                7'd101: recip_seed = 11'd571;
                7'd102: recip_seed = 11'd569;
                7'd103: recip_seed = 11'd566;
                7'd104: recip_seed = 11'd564;
                7'd105: recip_seed = 11'd561;
                7'd106: recip_seed = 11'd559;
                7'd107: recip_seed = 11'd557;
                7'd108: recip_seed = 11'd554;
                7'd109: recip_seed = 11'd552;
                7'd110: recip_seed = 11'd550;
                7'd111: recip_seed = 11'd547;
                7'd112: recip_seed = 11'd545;
                7'd113: recip_seed = 11'd543;
                7'd114: recip_seed = 11'd541;
                7'd115: recip_seed = 11'd538;
                7'd116: recip_seed = 11'd536;
                7'd117: recip_seed = 11'd534;
                7'd118: recip_seed = 11'd532;
                7'd119: recip_seed = 11'd530;
                7'd120: recip_seed = 11'd527;
                7'd121: recip_seed = 11'd525;
                7'd122: recip_seed = 11'd523;
                7'd123: recip_seed = 11'd521;
                7'd124: recip_seed = 11'd519;
                7'd125: recip_seed = 11'd517;
                7'd126: recip_seed = 11'd515;
                7'd127: recip_seed = 11'd513;
                default: recip_seed = 11'd513;
            endcase
        end
    endfunction

    reg        [LATENCY-1:0] rcp_valid;
    reg        [  TAG_W-1:0] rcp_tag          [0:LATENCY-1];
    reg        [       31:0] rcp_mant         [0:LATENCY-1];
    reg        [ SEED_W-1:0] rcp_seed_s1;
    reg        [ SEED_W-1:0] rcp_seed_s2;
    reg        [ SEED_W-1:0] rcp_seed_s3;
    reg        [ SEED_W-1:0] rcp_seed_s4;
    reg        [       28:0] rcp_prod_s2;
    reg signed [   E0_W-1:0] rcp_e0_s3;
    reg signed [       22:0] rcp_corr_high_s4;
    // Low product bits fall below the precision carried forward
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [       21:0] rcp_corr_low_s4;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [       17:0] rcp_r1_s5;
    reg        [       17:0] rcp_r1_s6;
    reg        [       17:0] rcp_r1_s7;
    reg        [       17:0] rcp_r1_s8;
    reg        [       17:0] rcp_r1_s9;
    // Bits 33:22 of the high half fall outside the 38-bit window of e1
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [       33:0] rcp_mr_high_s6;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [       33:0] rcp_mr_low_s6;
    reg        [       37:0] rcp_mr_s7;
    reg signed [   E1_W-1:0] rcp_e1_s8;
    reg signed [       22:0] rcp_corr_high_s9;
    // Low product bits fall below the precision carried forward
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [       35:0] rcp_corr_low_s9;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [       31:0] rcp_recip_s10;
    integer                  stage;

    wire       [       37:0] rcp_mr_sum;
    // Bits 8:0 of r1 fall below its kept precision
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [       26:0] rcp_r1_full;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bits 15:0 of e1 fall below its kept precision
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [       37:0] rcp_e1_full;
    /* verilator lint_on UNUSEDSIGNAL */
    // The top bits of e0 are sign copies
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [       28:0] rcp_e0_full;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       [       31:0] rcp_r2_full;

    // Join the split correction r0 e0 at bit 11
    assign rcp_r1_full = {rcp_seed_s4, 16'd0} + {{4{rcp_corr_high_s4[22]}}, rcp_corr_high_s4} +
                         {16'd0, rcp_corr_low_s4[21:11]};

    // Only bits 37:16 of m r1 reach e1, and bits 49:38 drop out of 2^48 - m r1
    hem_add_cs #(
        .WIDTH(38),
        .SPLIT(19)
    ) u_mr_sum (
        .a  ({rcp_mr_high_s6[21:0], 16'd0}),
        .b  ({4'd0, rcp_mr_low_s6}),
        .sum(rcp_mr_sum)
    );

    hem_add_cs #(
        .WIDTH(38),
        .SPLIT(19)
    ) u_e1_neg (
        .a  (~rcp_mr_s7),
        .b  (38'd1),
        .sum(rcp_e1_full)
    );

    assign rcp_e0_full = 29'h0800_0000 - rcp_prod_s2;

    // Join the split correction r1 e1 at bit 18, modulo 2^32
    assign rcp_r2_full = {rcp_r1_s9, 14'd0} + {{9{rcp_corr_high_s9[22]}}, rcp_corr_high_s9} +
                         {14'd0, rcp_corr_low_s9[35:18]};

    // Track valid, tag and mantissa
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rcp_valid <= {LATENCY{1'b0}};
        end else begin
            rcp_valid <= {rcp_valid[LATENCY-2:0], in_valid};
        end
    end

    always @(posedge clk) begin
        rcp_tag[0]  <= in_tag;
        rcp_mant[0] <= in_mant;
        for (stage = 1; stage < LATENCY; stage = stage + 1) begin
            rcp_tag[stage]  <= rcp_tag[stage-1];
            rcp_mant[stage] <= rcp_mant[stage-1];
        end
    end

    always @(posedge clk) begin
        // Look up the seed
        rcp_seed_s1 <= recip_seed(in_mant[30:24]);

        // First Newton step: e0 = 1 - m r0, r1 = r0 + r0 e0
        rcp_seed_s2 <= rcp_seed_s1;
        rcp_prod_s2 <= {11'd0, rcp_mant[0][31:14]} * {18'd0, rcp_seed_s1};
        rcp_seed_s3 <= rcp_seed_s2;
        rcp_e0_s3 <= $signed(rcp_e0_full[E0_W-1:0]);
        rcp_seed_s4 <= rcp_seed_s3;
        rcp_corr_high_s4 <= $signed(
            {1'b0, rcp_seed_s3}
        ) * $signed(
            {rcp_e0_s3[E0_W-1], rcp_e0_s3[E0_W-1:11]}
        );
        rcp_corr_low_s4 <= {11'd0, rcp_seed_s3} * {11'd0, rcp_e0_s3[10:0]};
        rcp_r1_s5 <= rcp_r1_full[26:9];

        // Second Newton step on the full mantissa
        rcp_r1_s6 <= rcp_r1_s5;
        rcp_mr_high_s6 <= {18'd0, rcp_mant[4][31:16]} * {16'd0, rcp_r1_s5};
        rcp_mr_low_s6 <= {18'd0, rcp_mant[4][15:0]} * {16'd0, rcp_r1_s5};
        rcp_r1_s7 <= rcp_r1_s6;
        rcp_mr_s7 <= rcp_mr_sum;
        rcp_r1_s8 <= rcp_r1_s7;
        rcp_e1_s8 <= $signed(rcp_e1_full[E1_W+15:16]);
        rcp_r1_s9 <= rcp_r1_s8;
        rcp_corr_high_s9 <= $signed(
            {1'b0, rcp_r1_s8}
        ) * $signed(
            {{15{rcp_e1_s8[E1_W-1]}}, rcp_e1_s8[E1_W-1:18]}
        );
        rcp_corr_low_s9 <= {18'd0, rcp_r1_s8} * {18'd0, rcp_e1_s8[17:0]};
        rcp_recip_s10 <= rcp_r2_full;
    end

    assign out_valid = rcp_valid[LATENCY-1];
    assign out_tag   = rcp_tag[LATENCY-1];
    assign out_recip = rcp_recip_s10;

endmodule
