// LDL engine unit test

`timescale 1ns / 1ps

module hem_ldl_tb;

    `include "hem_params.vh"

    localparam int N = HEM_LDL_MAX_N;
    localparam int TRI = HEM_LDL_TRI;
    localparam int FLT_W = HEM_FLT_W;
    localparam int CYCLE_LIMIT = 20000000;
    localparam int SOLVE_LIMIT = 4000;
    localparam int HEAD = 5;
    localparam int WORDS = HEAD + TRI + 2 * N + N + 1 + TRI;
    // Cycle budgets of the engine, start to done
    localparam int BUDGET_3_INVERSE = 1000;
    localparam int BUDGET_5_INVERSE = 1500;

    logic                     clk;
    logic                     rst_n;
    logic                     in_start;
    logic   [HEM_LDL_N_W-1:0] in_n;
    logic   [          N-1:0] in_held;
    logic                     in_inverse;
    logic                     ldl_rel_off;
    logic   [      FLT_W-1:0] ldl_floor;
    logic   [  TRI*FLT_W-1:0] in_matrix;
    logic   [    N*FLT_W-1:0] in_rhs;
    logic   [    N*FLT_W-1:0] in_fallback;
    logic                     out_ready;
    logic                     out_done;
    logic   [    N*FLT_W-1:0] out_x;
    logic   [          N-1:0] out_failed;
    logic   [  TRI*FLT_W-1:0] out_inverse;

    integer                   seed;
    int                       cycles;
    int                       passed;
    int                       failed;
    int                       gap_max;
    int                       rel_off_solves;
    int                       floor_solves;
    int                       worst          [2][N+1];
    longint                   total          [2][N+1];
    int                       solves         [2][N+1];

    hem_ldl u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (in_start),
        .in_n       (in_n),
        .in_held    (in_held),
        .in_inverse (in_inverse),
        .ldl_rel_off(ldl_rel_off),
        .ldl_floor  (ldl_floor),
        .in_matrix  (in_matrix),
        .in_rhs     (in_rhs),
        .in_fallback(in_fallback),
        .out_ready  (out_ready),
        .out_done   (out_done),
        .out_x      (out_x),
        .out_failed (out_failed),
        .out_inverse(out_inverse)
    );

    // Clock and watchdog
    initial clk = 1'b0;
    always #1.389 clk = ~clk;

    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > CYCLE_LIMIT) begin
            $display("TEST FAILED: watchdog at %0d cycles", cycles);
            $fatal(1, "watchdog");
        end
    end

    function automatic logic [FLT_W-1:0] random_word();
        return {$random(seed), $random(seed)};
    endfunction

    // Fill every input with noise between solves
    task automatic scramble_inputs();
        for (int i = 0; i < TRI; i++) in_matrix[i*FLT_W+:FLT_W] <= random_word();
        for (int i = 0; i < N; i++) begin
            in_rhs[i*FLT_W+:FLT_W]      <= random_word();
            in_fallback[i*FLT_W+:FLT_W] <= random_word();
        end
        in_n        <= $random(seed);
        in_held     <= $random(seed);
        in_inverse  <= $random(seed);
        ldl_rel_off <= $random(seed);
        ldl_floor   <= random_word();
    endtask

    task automatic run_system(input logic [63:0] words[WORDS], input int index);
        int               n;
        int               wait_cycles;
        int               start_cycle;
        int               spent;
        int               errors;
        int               inverse;
        int               gap;
        logic [FLT_W-1:0] want;
        logic [FLT_W-1:0] got;
        n           = int'(words[0]);
        inverse     = int'(words[2]);
        wait_cycles = 0;
        while (!out_ready) begin
            @(posedge clk);
            if (++wait_cycles > SOLVE_LIMIT) begin
                $display("TEST FAILED: engine never ready");
                $fatal(1, "ready");
            end
        end
        in_start    <= 1'b1;
        in_n        <= words[0][HEM_LDL_N_W-1:0];
        in_held     <= words[1][N-1:0];
        in_inverse  <= words[2][0];
        ldl_rel_off <= words[3][0];
        ldl_floor   <= words[4][FLT_W-1:0];
        rel_off_solves += int'(words[3][0]);
        floor_solves += int'(words[4][FLT_W-2:0] != 0);
        for (int i = 0; i < TRI; i++) in_matrix[i*FLT_W+:FLT_W] <= words[HEAD+i][FLT_W-1:0];
        for (int i = 0; i < N; i++) begin
            in_rhs[i*FLT_W+:FLT_W]      <= words[HEAD+TRI+i][FLT_W-1:0];
            in_fallback[i*FLT_W+:FLT_W] <= words[HEAD+TRI+N+i][FLT_W-1:0];
        end
        @(posedge clk);
        start_cycle = cycles;
        in_start <= 1'b0;
        wait_cycles = 0;
        while (!out_done) begin
            // The switch and the floor count only at the start, so change them during the run
            ldl_rel_off <= $random(seed);
            ldl_floor   <= random_word();
            @(posedge clk);
            if (out_ready && !out_done) begin
                failed++;
                $display("Error: system %0d ready before done", index);
                return;
            end
            if (++wait_cycles > SOLVE_LIMIT) begin
                $display("TEST FAILED: system %0d never done", index);
                $fatal(1, "done");
            end
        end
        spent = cycles - start_cycle;
        if (spent > worst[inverse][n]) worst[inverse][n] = spent;
        total[inverse][n] += spent;
        solves[inverse][n]++;

        // Release the inputs, which the outputs must not follow
        gap = $unsigned($random(seed)) % (gap_max + 1);
        if (gap != 0) begin
            scramble_inputs();
            repeat (gap) @(posedge clk);
        end

        errors = 0;
        for (int k = 0; k < N; k++) begin
            want = words[HEAD+TRI+2*N+k][FLT_W-1:0];
            got  = out_x[k*FLT_W+:FLT_W];
            if (got !== want) begin
                errors++;
                if (failed < 20)
                    $display("Error: system %0d x[%0d] %h, expected %h", index, k, got, want);
            end
        end
        if (out_failed !== words[HEAD+TRI+3*N][N-1:0]) begin
            errors++;
            if (failed < 20)
                $display(
                    "Error: system %0d failed set %b, expected %b",
                    index,
                    out_failed,
                    words[HEAD+TRI+3*N][N-1:0]
                );
        end
        for (int i = 0; i < TRI; i++) begin
            want = words[HEAD+TRI+3*N+1+i][FLT_W-1:0];
            got  = out_inverse[i*FLT_W+:FLT_W];
            if (got !== want) begin
                errors++;
                if (failed < 20)
                    $display("Error: system %0d inverse[%0d] %h, expected %h", index, i, got, want);
            end
        end
        if (errors == 0) passed++;
        else failed++;
    endtask

    task automatic run_file();
        int          fd;
        int          index;
        int          code;
        logic [63:0] words [WORDS];
        fd = $fopen("systems.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: systems.txt is missing");
            $fatal(1, "no systems.txt");
        end
        index = 0;
        while (!$feof(
            fd
        )) begin
            code = $fscanf(fd, "%h", words[0]);
            if (code <= 0) break;
            for (int w = 1; w < WORDS; w++) begin
                code = $fscanf(fd, "%h", words[w]);
                if (code != 1) begin
                    $display("TEST FAILED: systems.txt entry %0d is short", index);
                    $fatal(1, "bad systems.txt");
                end
            end
            run_system(words, index);
            index++;
            if (index % 50 == 0)
                $display("run: %0d systems, %0d passed, %0d failed", index, passed, failed);
        end
        $fclose(fd);
        $display("run: %0d systems solved, %0d with the relative pivot test off, %0d with a floor", index,
                 rel_off_solves, floor_solves);
    endtask

    initial begin
        passed = 0;
        failed = 0;
        cycles = 0;
        rel_off_solves = 0;
        floor_solves = 0;
        for (int v = 0; v < 2; v++) begin
            for (int n = 0; n <= N; n++) begin
                worst[v][n]  = 0;
                total[v][n]  = 0;
                solves[v][n] = 0;
            end
        end
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 8;
        $display("hem_ldl_tb: seed %0d, gaps up to %0d cycles", seed, gap_max);
        rst_n    = 1'b0;
        in_start = 1'b0;
        scramble_inputs();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        run_file();

        // Report the cycles from start to done
        for (int v = 0; v < 2; v++) begin
            for (int n = 2; n <= N; n++) begin
                if (solves[v][n] != 0) begin
                    $display("cycles: n %0d %s inverse, %0d solves, mean %0d, worst %0d", n,
                             v ? "with" : "without", solves[v][n], total[v][n] / solves[v][n],
                             worst[v][n]);
                end
            end
        end
        if (worst[1][3] > BUDGET_3_INVERSE || worst[1][5] > BUDGET_5_INVERSE) begin
            failed++;
            $display(
                "Error: solve cycles over the budget (%0d for n = 3, %0d for n = 5, with inverse)",
                BUDGET_3_INVERSE, BUDGET_5_INVERSE);
        end
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
