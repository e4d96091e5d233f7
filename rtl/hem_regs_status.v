// Register file counters, status bits and interrupt

module hem_regs_status (
    clk,
    rst_n,
    reg_apb_write,
    reg_word,
    reg_irq_wdata,
    reg_irq_wstrb,
    reg_start_accept,
    reg_start_refuse,
    reg_start_busy,
    frm_done,
    frm_err_busy,
    frm_err_config,
    frm_axi_err,
    dma_err_desc_inc,
    dma_err_rresp_inc,
    dma_err_bresp_inc,
    kf_done,
    kf_err,
    cal_done,
    reg_cnt_flat,
    reg_cfg_err,
    reg_busy_err,
    reg_axi_err,
    reg_irq_status,
    reg_irq_enable,
    irq
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"

    localparam integer COUNTERS = 5;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;

    input wire clk;
    input wire rst_n;

    // Register writes
    input wire reg_apb_write;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [IRQ_W-1:0] reg_irq_wdata;
    input wire reg_irq_wstrb;

    // START as the register file judged it
    input wire reg_start_accept;
    input wire reg_start_refuse;
    input wire reg_start_busy;

    // Events
    input wire frm_done;
    input wire frm_err_busy;
    input wire frm_err_config;
    input wire frm_axi_err;
    input wire dma_err_desc_inc;
    input wire dma_err_rresp_inc;
    input wire dma_err_bresp_inc;
    input wire kf_done;
    input wire kf_err;
    input wire cal_done;

    output wire [COUNTERS*WORD_W-1:0] reg_cnt_flat;
    output reg reg_cfg_err;
    output reg reg_busy_err;
    output reg reg_axi_err;
    output reg [IRQ_W-1:0] reg_irq_status;
    output reg [IRQ_W-1:0] reg_irq_enable;
    output reg irq;

    wire [COUNTERS-1:0] reg_cnt_inc;
    wire [   IRQ_W-1:0] reg_irq_set;
    wire [   IRQ_W-1:0] reg_irq_clear;

    genvar index;

    // Error counters
    assign reg_cnt_inc = {
        dma_err_bresp_inc, dma_err_rresp_inc, dma_err_desc_inc, frm_err_config, frm_err_busy
    };

    generate
        for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
            localparam integer STEP = 4 * index;
            localparam [11:0] OFFSET = REG_ERR_BUSY + STEP[11:0];

            hem_regs_count u_count (
                .clk  (clk),
                .rst_n(rst_n),
                .clear(reg_apb_write && reg_word == OFFSET[11:2]),
                .inc  (reg_cnt_inc[index]),
                .count(reg_cnt_flat[index*32+:32])
            );
        end
    endgenerate

    // Status bits
    // Take the START in the cycle of reg_start, where STATUS reads fold it in, and not
    // from the frame controller's outcome. That lands a cycle later and would leave a
    // cycle in which a read shows the START neither way.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_cfg_err  <= 1'b0;
            reg_busy_err <= 1'b0;
            reg_axi_err  <= 1'b0;
        end else begin
            reg_cfg_err  <= reg_start_refuse || (reg_cfg_err && !reg_start_accept);
            reg_busy_err <= reg_start_busy || (reg_busy_err && !reg_start_accept);
            reg_axi_err  <= (frm_axi_err || reg_axi_err) && !reg_start_accept;
        end
    end

    // Interrupt status and enable
    assign reg_irq_set[IRQ_FRAME_DONE] = frm_done;
    assign reg_irq_set[IRQ_START_ERR] = frm_err_busy || frm_err_config;
    assign reg_irq_set[IRQ_AXI_ERR] = frm_axi_err;
    assign reg_irq_set[IRQ_FILTER_DONE] = kf_done;
    assign reg_irq_set[IRQ_FILTER_ERR] = kf_err;
    assign reg_irq_set[IRQ_CAL_DONE] = cal_done;
    assign reg_irq_clear = (reg_apb_write && reg_word == REG_IRQ_STATUS[11:2] && reg_irq_wstrb)
        ? reg_irq_wdata : {IRQ_W{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_irq_status <= {IRQ_W{1'b0}};
            reg_irq_enable <= {IRQ_W{1'b0}};
            irq            <= 1'b0;
        end else begin
            reg_irq_status <= (reg_irq_status & ~reg_irq_clear) | reg_irq_set;
            if (reg_apb_write && reg_word == REG_IRQ_ENABLE[11:2] && reg_irq_wstrb) begin
                reg_irq_enable <= reg_irq_wdata;
            end
            irq <= |(reg_irq_status & reg_irq_enable);
        end
    end

endmodule
