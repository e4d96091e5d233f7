// RAM wrapper unit test

`timescale 1ns / 1ps

module hem_ram_sp_tb;

    localparam int PORTS = 3;
    localparam int OPS = 6000;
    localparam int CYCLE_LIMIT = 200000;

    localparam int WIDTHS[PORTS] = '{128, 39, 32};
    localparam int DEPTHS[PORTS] = '{256, 2048, 128};

    logic         clk;
    logic         ce    [PORTS];
    logic         we    [PORTS];
    logic [10:0]  addr  [PORTS];
    logic [127:0] wdata [PORTS];
    logic [127:0] rdata [PORTS];

    logic [127:0] model [PORTS][int];
    integer       seed;
    int           passed;
    int           failed;
    longint       cycles;

    hem_ram_sp #(
        .WIDTH (128),
        .DEPTH (256),
        .ADDR_W(8)
    ) u_dut_macro_wide (
        .clk  (clk),
        .ce   (ce[0]),
        .we   (we[0]),
        .addr (addr[0][7:0]),
        .wdata(wdata[0]),
        .rdata(rdata[0])
    );

    hem_ram_sp #(
        .WIDTH (39),
        .DEPTH (2048),
        .ADDR_W(11)
    ) u_dut_macro_deep (
        .clk  (clk),
        .ce   (ce[1]),
        .we   (we[1]),
        .addr (addr[1]),
        .wdata(wdata[1][38:0]),
        .rdata(rdata[1][38:0])
    );

    hem_ram_sp #(
        .WIDTH (32),
        .DEPTH (128),
        .ADDR_W(7)
    ) u_dut_flops (
        .clk  (clk),
        .ce   (ce[2]),
        .we   (we[2]),
        .addr (addr[2][6:0]),
        .wdata(wdata[2][31:0]),
        .rdata(rdata[2][31:0])
    );

    assign rdata[1][127:39] = '0;
    assign rdata[2][127:32] = '0;

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Draw a word of the given width
    function automatic logic [127:0] draw_word(input int width);
        logic [127:0] word;
        for (int part = 0; part < 4; part++) word[32*part+:32] = $random(seed);
        return word & ((128'd1 << width) - 1);
    endfunction

    // Run random accesses on one port, reading only written rows
    task automatic run_port(input int port);
        logic [127:0] expected;
        logic         expect_valid;
        int           row;
        expect_valid = 1'b0;
        for (int op = 0; op < OPS; op++) begin
            row = $unsigned($random(seed)) % (op < OPS / 2 ? 16 : DEPTHS[port]);
            ce[port]    <= ($random(seed) & 3) != 0;
            we[port]    <= ($random(seed) & 1) || !model[port].exists(row);
            addr[port]  <= row;
            wdata[port] <= draw_word(WIDTHS[port]);
            @(posedge clk);
            #0.1;

            // Hold or update the expected read data
            if (ce[port] && we[port]) begin
                model[port][row] = wdata[port];
            end else if (ce[port]) begin
                expected     = model[port][row];
                expect_valid = 1'b1;
            end
            if (expect_valid) begin
                if (rdata[port] === expected) begin
                    passed++;
                end else begin
                    failed++;
                    $display("Error: port %0d row %0d read %h, expected %h", port, row, rdata[port], expected);
                end
            end
        end
        ce[port] <= 1'b0;
        @(posedge clk);
    endtask

    initial begin
        passed = 0;
        failed = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        $display("hem_ram_sp_tb: seed %0d", seed);
        for (int port = 0; port < PORTS; port++) begin
            ce[port]    = 1'b0;
            we[port]    = 1'b0;
            addr[port]  = '0;
            wdata[port] = '0;
        end
        repeat (2) @(posedge clk);

        for (int port = 0; port < PORTS; port++) begin
            run_port(port);
            $display("%0dx%0d: %0d passed, %0d failed", DEPTHS[port], WIDTHS[port], passed, failed);
        end

        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
