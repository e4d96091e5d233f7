// Floating-point unit test

`timescale 1ns / 1ps

module hem_float_tb;

    `include "hem_params.vh"

    localparam int CYCLE_LIMIT = 4000000;
    localparam int UNITS = 8;
    localparam int OP_MUL = 0;
    localparam int OP_ADD = 1;
    localparam int OP_SUB = 2;
    localparam int OP_RECIP = 3;
    localparam int OP_FL48 = 4;
    localparam int OP_TOFIX32 = 5;
    localparam int OP_FL20 = 6;
    localparam int OP_TOFIX16 = 7;
    localparam int RECIP_LIMIT = 40;

    typedef struct {
        logic [63:0] first;
        logic [63:0] second;
        logic [63:0] want;
        int          cycle;
        int          op;
    } item_t;

    logic clk;
    logic rst_n;

    logic mul_in_valid;
    logic [HEM_FLT_W-1:0] mul_in_a;
    logic [HEM_FLT_W-1:0] mul_in_b;
    logic mul_out_valid;
    logic [HEM_FLT_W-1:0] mul_out_value;

    logic add_in_valid;
    logic [HEM_FLT_W-1:0] add_in_a;
    logic [HEM_FLT_W-1:0] add_in_b;
    logic add_in_subtract;
    logic add_out_valid;
    logic [HEM_FLT_W-1:0] add_out_value;

    logic rcp_in_valid;
    logic rcp_in_ready;
    logic [HEM_FLT_W-1:0] rcp_in_a;
    logic rcp_out_valid;
    logic [HEM_FLT_W-1:0] rcp_out_value;

    logic fl48_in_valid;
    logic [47:0] fl48_in_value;
    logic [9:0] fl48_in_exp;
    logic fl48_out_valid;
    logic [HEM_FLT_W-1:0] fl48_out_value;

    logic fl20_in_valid;
    logic [19:0] fl20_in_value;
    logic [9:0] fl20_in_exp;
    logic fl20_out_valid;
    logic [HEM_FLT_W-1:0] fl20_out_value;

    logic fix32_in_valid;
    logic [HEM_FLT_W-1:0] fix32_in_value;
    logic [9:0] fix32_in_exp;
    logic fix32_out_valid;
    logic [31:0] fix32_out_value;

    logic fix16_in_valid;
    logic [HEM_FLT_W-1:0] fix16_in_value;
    logic [9:0] fix16_in_exp;
    logic fix16_out_valid;
    logic [15:0] fix16_out_value;

    item_t queue_add[$];
    item_t queue_mul[$];
    item_t queue_rcp[$];
    item_t queue_fl48[$];
    item_t queue_fl20[$];
    item_t queue_fix32[$];
    item_t queue_fix16[$];
    integer seed;
    int cycles;
    int passed;
    int failed;
    int per_op_passed[UNITS];
    int bubble_pct;
    string op_names[UNITS] = '{"mul", "add", "sub", "recip", "fl48", "tofix32", "fl20", "tofix16"};

    hem_fmul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mul_in_valid),
        .in_a     (mul_in_a),
        .in_b     (mul_in_b),
        .out_valid(mul_out_valid),
        .out_value(mul_out_value)
    );

    hem_fadd u_add (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (add_in_valid),
        .in_a       (add_in_a),
        .in_b       (add_in_b),
        .in_subtract(add_in_subtract),
        .out_valid  (add_out_valid),
        .out_value  (add_out_value)
    );

    hem_frecip u_rcp (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rcp_in_valid),
        .in_ready (rcp_in_ready),
        .in_a     (rcp_in_a),
        .out_valid(rcp_out_valid),
        .out_value(rcp_out_value)
    );

    hem_fconv_in #(
        .IN_W(48)
    ) u_fl48 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fl48_in_valid),
        .in_value (fl48_in_value),
        .in_exp   (fl48_in_exp),
        .out_valid(fl48_out_valid),
        .out_value(fl48_out_value)
    );

    hem_fconv_in #(
        .IN_W(20)
    ) u_fl20 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fl20_in_valid),
        .in_value (fl20_in_value),
        .in_exp   (fl20_in_exp),
        .out_valid(fl20_out_valid),
        .out_value(fl20_out_value)
    );

    hem_fconv_out #(
        .OUT_W(32)
    ) u_fix32 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fix32_in_valid),
        .in_value (fix32_in_value),
        .in_exp   (fix32_in_exp),
        .out_valid(fix32_out_valid),
        .out_value(fix32_out_value)
    );

    hem_fconv_out #(
        .OUT_W(16)
    ) u_fix16 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fix16_in_valid),
        .in_value (fix16_in_value),
        .in_exp   (fix16_in_exp),
        .out_valid(fix16_out_valid),
        .out_value(fix16_out_value)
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

    // Compare one result with the oldest expected item of its unit
    task automatic check(input string unit, ref item_t queue[$], input logic [63:0] got,
                         input int latency);
        item_t want;
        if (queue.size() == 0) begin
            failed++;
            $display("Error: %s gave an unexpected result %h at cycle %0d", unit, got, cycles);
            return;
        end
        want = queue.pop_front();
        if (latency > 0 && cycles - want.cycle != latency) begin
            failed++;
            $display("Error: %s latency %0d cycles, expected %0d", unit, cycles - want.cycle,
                     latency);
        end
        if (got !== want.want) begin
            failed++;
            if (failed < 30) begin
                $display("Error: %s %h %h gave %h, expected %h", op_names[want.op], want.first,
                         want.second, got, want.want);
            end
        end else begin
            passed++;
            per_op_passed[want.op]++;
        end
    endtask

    always @(posedge clk) begin
        if (rst_n) begin
            if (mul_out_valid) check("mul", queue_mul, 64'(mul_out_value), HEM_FMUL_LAT);
            if (add_out_valid) check("add", queue_add, 64'(add_out_value), HEM_FADD_LAT);
            if (rcp_out_valid) check("recip", queue_rcp, 64'(rcp_out_value), 0);
            if (fl48_out_valid) check("fl48", queue_fl48, 64'(fl48_out_value), HEM_FCONV_LAT);
            if (fl20_out_valid) check("fl20", queue_fl20, 64'(fl20_out_value), HEM_FCONV_LAT);
            if (fix32_out_valid) check("tofix32", queue_fix32, 64'(fix32_out_value), HEM_FCONV_LAT);
            if (fix16_out_valid) check("tofix16", queue_fix16, 64'(fix16_out_value), HEM_FCONV_LAT);
        end
    end

    // Recip results come back within its own bound
    always @(posedge clk) begin
        if (rst_n && queue_rcp.size() != 0 && cycles - queue_rcp[0].cycle > RECIP_LIMIT) begin
            failed++;
            $display("Error: recip result missing %0d cycles after its operand",
                     cycles - queue_rcp[0].cycle);
            void'(queue_rcp.pop_front());
        end
    end

    task automatic idle_inputs();
        mul_in_valid   <= 1'b0;
        add_in_valid   <= 1'b0;
        rcp_in_valid   <= 1'b0;
        fl48_in_valid  <= 1'b0;
        fl20_in_valid  <= 1'b0;
        fix32_in_valid <= 1'b0;
        fix16_in_valid <= 1'b0;
    endtask

    // Scramble the operand buses while no operation is presented
    task automatic scramble_inputs();
        mul_in_a        <= {$random(seed), $random(seed)};
        mul_in_b        <= {$random(seed), $random(seed)};
        add_in_a        <= {$random(seed), $random(seed)};
        add_in_b        <= {$random(seed), $random(seed)};
        add_in_subtract <= $random(seed);
        fl48_in_value   <= {$random(seed), $random(seed)};
        fix32_in_value  <= {$random(seed), $random(seed)};
    endtask

    task automatic drive_vectors();
        int           fd;
        int           fields;
        int           op;
        int           lines;
        logic  [63:0] first;
        logic  [63:0] second;
        logic  [63:0] want;
        item_t        item;
        int           wait_cycles;
        fd = $fopen("vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: vectors.txt is missing");
            $fatal(1, "no vectors.txt");
        end
        lines = 0;
        while (!$feof(
            fd
        )) begin
            fields = $fscanf(fd, "%d %h %h %h\n", op, first, second, want);
            if (fields <= 0) break;
            if (fields != 4 || op < 0 || op >= UNITS) begin
                failed++;
                $display("Error: vectors.txt line %0d unreadable", lines + 1);
                break;
            end
            while (($unsigned(
                $random(seed)
            ) % 100) < bubble_pct) begin
                idle_inputs();
                scramble_inputs();
                @(posedge clk);
            end
            idle_inputs();
            item.first  = first;
            item.second = second;
            item.want   = want;
            item.op     = op;
            item.cycle  = cycles + 1;
            case (op)
                OP_MUL: begin
                    mul_in_valid <= 1'b1;
                    mul_in_a     <= first[HEM_FLT_W-1:0];
                    mul_in_b     <= second[HEM_FLT_W-1:0];
                    queue_mul.push_back(item);
                end
                OP_ADD, OP_SUB: begin
                    add_in_valid    <= 1'b1;
                    add_in_a        <= first[HEM_FLT_W-1:0];
                    add_in_b        <= second[HEM_FLT_W-1:0];
                    add_in_subtract <= (op == OP_SUB);
                    queue_add.push_back(item);
                end
                OP_RECIP: begin
                    wait_cycles = 0;
                    while (!rcp_in_ready) begin
                        @(posedge clk);
                        wait_cycles++;
                        if (wait_cycles > RECIP_LIMIT) begin
                            $display("TEST FAILED: recip never ready");
                            $fatal(1, "recip ready");
                        end
                    end
                    item.cycle = cycles;
                    rcp_in_valid <= 1'b1;
                    rcp_in_a     <= first[HEM_FLT_W-1:0];
                    queue_rcp.push_back(item);
                    @(posedge clk);
                    rcp_in_valid <= 1'b0;
                    rcp_in_a     <= {$random(seed), $random(seed)};
                    // Keep in_valid high while busy to show it is ignored
                    if ($random(seed) % 2) rcp_in_valid <= 1'b1;
                    @(posedge clk);
                    rcp_in_valid <= 1'b0;
                    if (rcp_in_ready) begin
                        failed++;
                        $display("Error: recip ready while busy");
                    end
                end
                OP_FL48: begin
                    fl48_in_valid <= 1'b1;
                    fl48_in_value <= first[47:0];
                    fl48_in_exp   <= second[9:0];
                    queue_fl48.push_back(item);
                end
                OP_FL20: begin
                    fl20_in_valid <= 1'b1;
                    fl20_in_value <= first[19:0];
                    fl20_in_exp   <= second[9:0];
                    queue_fl20.push_back(item);
                end
                OP_TOFIX32: begin
                    fix32_in_valid <= 1'b1;
                    fix32_in_value <= first[HEM_FLT_W-1:0];
                    fix32_in_exp   <= second[9:0];
                    queue_fix32.push_back(item);
                end
                default: begin
                    fix16_in_valid <= 1'b1;
                    fix16_in_value <= first[HEM_FLT_W-1:0];
                    fix16_in_exp   <= second[9:0];
                    queue_fix16.push_back(item);
                end
            endcase
            @(posedge clk);
            lines++;
            if (lines % 5000 == 0)
                $display("drive: %0d vectors sent, %0d passed, %0d failed", lines, passed, failed);
        end
        idle_inputs();
        $fclose(fd);
        $display("drive: %0d vectors sent", lines);
    endtask

    initial begin
        passed = 0;
        failed = 0;
        cycles = 0;
        foreach (per_op_passed[op]) per_op_passed[op] = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("bubble_pct=%d", bubble_pct)) bubble_pct = 20;
        $display("hem_float_tb: seed %0d, bubbles %0d%%", seed, bubble_pct);
        rst_n = 1'b0;
        idle_inputs();
        scramble_inputs();
        rcp_in_a       = '0;
        fl20_in_value  = '0;
        fl48_in_exp    = '0;
        fl20_in_exp    = '0;
        fix32_in_exp   = '0;
        fix16_in_value = '0;
        fix16_in_exp   = '0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        drive_vectors();
        repeat (RECIP_LIMIT + 10) @(posedge clk);

        foreach (per_op_passed[op])
        $display("%-8s %0d results matched", op_names[op], per_op_passed[op]);
        if (queue_mul.size() + queue_add.size() + queue_rcp.size() + queue_fl48.size() + queue_fl20.size() +
            queue_fix32.size() + queue_fix16.size() != 0) begin
            failed++;
            $display("Error: expected results never came");
        end
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
