// Hronov-EME fixed-point helpers

// Round a Q2.34 product of two Q1.17 values to Q1.17, half up, and saturate
function automatic signed [17:0] hem_mul17_round;
    input signed [35:0] value;
    reg signed [35:0] rounded;
    begin
        rounded = (value + 36'sd65536) >>> 17;
        if (rounded > 36'sd131071) begin
            hem_mul17_round = 18'sh1FFFF;
        end else if (rounded < -36'sd131072) begin
            hem_mul17_round = -18'sh20000;
        end else begin
            hem_mul17_round = $signed(rounded[17:0]);
        end
    end
endfunction
