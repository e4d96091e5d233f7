// Direction-cosine unit checker

module hem_dcu_chk #(
    parameter int LATENCY = 26
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_det_valid,
    input logic        ing_det_end,
    input logic [11:0] ing_det_index,
    input logic        mount_req_valid,
    input logic        dcu_ent_valid,
    input logic        dcu_ent_end,
    input logic [11:0] dcu_ent_index
);

    logic [31:0] chk_in_count;
    logic [31:0] chk_out_count;
    logic [ 7:0] chk_age;
    logic        chk_warm;

    // Compare with the past only once the pipeline has run a full latency out of reset
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_age <= '0;
        end else if (!chk_warm) begin
            chk_age <= chk_age + 8'd1;
        end
    end

    assign chk_warm = (chk_age > LATENCY);

    // Count detections in and entries out
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_in_count  <= '0;
            chk_out_count <= '0;
        end else begin
            chk_in_count  <= chk_in_count + (ing_det_valid ? 32'd1 : 32'd0);
            chk_out_count <= chk_out_count + (dcu_ent_valid ? 32'd1 : 32'd0);
        end
    end

    // Fixed latency for entries and the end marker
    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> dcu_ent_valid == $past(
        ing_det_valid, LATENCY
    ))
    else
        $error(
            "hem_dcu_chk: entry valid does not follow the input after %0d cycles in %m", LATENCY
        );

    a_end_latency :
    assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> dcu_ent_end == $past(
        ing_det_end, LATENCY
    ))
    else
        $error("hem_dcu_chk: end marker does not follow the input after %0d cycles in %m", LATENCY);

    a_index_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_warm && dcu_ent_valid) |-> dcu_ent_index == $past(
        ing_det_index, LATENCY
    ))
    else $error("hem_dcu_chk: entry index %0d changed on the way in %m", dcu_ent_index);

    // Every detection is out when its end marker leaves
    a_count_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_warm && dcu_ent_end) |-> chk_out_count == $past(
        chk_in_count, LATENCY
    ))
    else
        $error(
            "hem_dcu_chk: %0d entries out at the end marker, inputs differ in %m", chk_out_count
        );

    a_end_alone :
    assert property (@(posedge clk) disable iff (!rst_n) !(dcu_ent_valid && dcu_ent_end))
    else $error("hem_dcu_chk: entry and end marker in one cycle in %m");

    // The shared CORDIC takes no detection while the mount matrices are computed
    a_no_detection_in_setup :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(mount_req_valid && (ing_det_valid || ing_det_end)))
    else $error("hem_dcu_chk: detection during the mount setup in %m");

endmodule

bind hem_dcu hem_dcu_chk #(
    .LATENCY(LATENCY)
) u_hem_dcu_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_det_valid  (ing_det_valid),
    .ing_det_end    (ing_det_end),
    .ing_det_index  (ing_det_index),
    .mount_req_valid(dcu_mount_req_valid),
    .dcu_ent_valid  (dcu_ent_valid),
    .dcu_ent_end    (dcu_ent_end),
    .dcu_ent_index  (dcu_ent_index)
);
