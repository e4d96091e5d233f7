// Reads of the solve's failed set

    // Check every read of a flag value by an instruction that the engine can act on
    function m073_in_set;
        input integer index;
        begin
            m073_in_set = index >= `M073_FIRST && index < `M073_FIRST + `M073_COUNT;
        end
    endfunction

    integer m073_bit;

    // Start from reset
    always @(*) begin
        if ($initstate) assume (!rst_n);
    end

    always @(*) begin
        if (fen_inst_valid && fen_cond_en) begin
            assert (!m073_in_set(fen_cond_flag));
        end
        if (fen_inst_valid && fen_op == OP_FLAG) begin
            assert (!m073_in_set(fen_src_a[FLAG_W-1:0]));
            assert (!m073_in_set(fen_src_b[FLAG_W-1:0]));
        end
        if (fen_inst_valid && fen_op == OP_LDL) begin
            for (m073_bit = 0; m073_bit < `M073_COUNT; m073_bit = m073_bit + 1) begin
                assert (!m073_in_set(fen_src_a[FLAG_W-1:0] + m073_bit));
            end
        end
    end
