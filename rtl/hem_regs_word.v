// Shadowed configuration word

module hem_regs_word (
    clk,
    rst_n,
    write,
    pwdata,
    pstrb,
    commit,
    shadow,
    active
);

    parameter [31:0] MASK = 32'hFFFF_FFFF;
    parameter [31:0] RESET = 32'h0000_0000;

    input wire clk;
    input wire rst_n;
    input wire write;
    input wire [31:0] pwdata;
    input wire [3:0] pstrb;
    input wire commit;
    output reg [31:0] shadow;
    output reg [31:0] active;

    wire [31:0] word_strobe;

    // Write the strobed bytes of the shadow copy, and copy it at commit
    assign word_strobe = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            shadow <= RESET;
        end else if (write) begin
            shadow <= ((pwdata & word_strobe) | (shadow & ~word_strobe)) & MASK;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active <= RESET;
        end else if (commit) begin
            active <= shadow;
        end
    end

endmodule
