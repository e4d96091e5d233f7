// Hronov-EME float comparison

// Exact comparison a > b of two values of the float format
function hem_float_greater;
    input [HEM_FLT_W-1:0] a;
    input [HEM_FLT_W-1:0] b;
    reg a_zero;
    reg b_zero;
    reg magnitude_greater;
    reg magnitude_less;
    begin
        a_zero = a[HEM_FLT_MAG_W-1:0] == 0;
        b_zero = b[HEM_FLT_MAG_W-1:0] == 0;
        magnitude_greater =
            $signed(a[FLT_EXP_MSB:FLT_EXP_LSB]) > $signed(b[FLT_EXP_MSB:FLT_EXP_LSB]) ||
            (a[FLT_EXP_MSB:FLT_EXP_LSB] == b[FLT_EXP_MSB:FLT_EXP_LSB] &&
             a[HEM_FLT_MAG_W-1:0] > b[HEM_FLT_MAG_W-1:0]);
        magnitude_less =
            $signed(a[FLT_EXP_MSB:FLT_EXP_LSB]) < $signed(b[FLT_EXP_MSB:FLT_EXP_LSB]) ||
            (a[FLT_EXP_MSB:FLT_EXP_LSB] == b[FLT_EXP_MSB:FLT_EXP_LSB] &&
             a[HEM_FLT_MAG_W-1:0] < b[HEM_FLT_MAG_W-1:0]);
        if (a_zero) begin
            hem_float_greater = !b_zero && b[FLT_SIGN_BIT];
        end else if (b_zero) begin
            hem_float_greater = !a[FLT_SIGN_BIT];
        end else if (a[FLT_SIGN_BIT] != b[FLT_SIGN_BIT]) begin
            hem_float_greater = !a[FLT_SIGN_BIT];
        end else begin
            hem_float_greater = a[FLT_SIGN_BIT] ? magnitude_less : magnitude_greater;
        end
    end
endfunction
