// Calibration engine unit test

`timescale 1ns / 1ps

module hem_cal_engine_tb;

  `include "hem_params.vh"
  `include "hem_cal.vh"

  localparam int S = HEM_SENSORS;
  localparam int FW = HEM_FLT_W;
  localparam int STATE_WORDS = 12;
  localparam longint CYCLE_LIMIT = 20000000;
  localparam int STEP_WAIT = 20000;
  localparam int STEP_LIMIT = 4000;
  localparam int GROUND_STEP_LIMIT = 5000;
  localparam int JOB_WAIT = 20000;

  // Ports
  logic                    clk;
  logic                    rst_n;
  logic                    eng_start;
  logic [           S-1:0] eng_clear;
  logic                    eng_clear_valid;
  logic [             2:0] eng_sensor_count;
  logic                    eng_fit3d;
  logic                    eng_apply;
  logic [             3:0] eng_forget;
  logic [            23:0] eng_sigma;
  logic [            15:0] eng_gate;
  logic [            23:0] eng_eps;
  logic [            23:0] eng_var_thr;
  logic [            15:0] eng_alat;
  logic [            15:0] eng_min_speed;
  logic [            14:0] eng_limit;
  logic                    eng_prior_valid;
  logic [            19:0] eng_prior_speed;
  logic [            19:0] eng_prior_yaw;
  logic [           S-1:0] eng_usable;
  logic [      S*3*20-1:0] eng_vel;
  logic [      S*6*FW-1:0] eng_info;
  logic [S*CAL_PRED_W-1:0] eng_pred;
  logic [         S*2-1:0] eng_kind;
  logic [           S-1:0] eng_vert;
  logic [S*CAL_GEOM_W-1:0] eng_geom;
  logic [S*CAL_CORR_W-1:0] eng_corr;
  wire                     eng_busy;
  wire                     eng_done;
  wire                     eng_res_valid;
  wire  [             2:0] eng_res_sensor;
  wire                     eng_res_updated;
  wire                     eng_res_gated;
  wire                     eng_res_prior_ref;
  wire                     eng_res_alat_refused;
  wire  [             2:0] eng_res_observed;
  wire  [             2:0] eng_res_beyond;
  wire  [            47:0] eng_res_target;
  logic                    eng_gjob_start;
  logic [             1:0] eng_gjob_kind;
  logic [             2:0] eng_gjob_sensor;
  logic [            12:0] eng_gjob_count;
  logic                    eng_gjob_enough;
  logic [             1:0] eng_gjob_held;
  logic [           479:0] eng_gjob_sums;
  logic [           S-1:0] eng_gjob_planes;
  logic [         2*S-1:0] eng_gjob_held_all;
  logic [            15:0] eng_gnd_noise;
  logic [            11:0] eng_gnd_suspect;
  logic [            15:0] eng_ground_z;
  logic [          48*S-1:0] eng_mount;
  logic                    eng_gnd_frame;
  logic [         2*S-1:0] eng_gnd_rows;
  logic [            23:0] eng_gnd_sigma;
  logic [            15:0] eng_gnd_gate;
  wire                     eng_res_gnd_updated;
  wire                     eng_res_gnd_gated;
  wire                     eng_gjob_done;
  wire                     eng_gjob_valid;
  wire  [            53:0] eng_gjob_plane;
  wire  [             1:0] eng_gjob_held_out;
  wire  [           143:0] eng_gjob_words;
  wire  [           255:0] eng_gjob_road;
  wire  [           S-1:0] eng_gjob_suspect;
  wire  [           S-1:0] eng_gjob_ref;
  wire  [         2*S-1:0] eng_gjob_rows;

  hem_cal_engine u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_start           (eng_start),
      .eng_clear           (eng_clear),
      .eng_clear_valid     (eng_clear_valid),
      .eng_sensor_count    (eng_sensor_count),
      .eng_fit3d           (eng_fit3d),
      .eng_apply           (eng_apply),
      .eng_forget          (eng_forget),
      .eng_sigma           (eng_sigma),
      .eng_gate            (eng_gate),
      .eng_eps             (eng_eps),
      .eng_var_thr         (eng_var_thr),
      .eng_alat            (eng_alat),
      .eng_min_speed       (eng_min_speed),
      .eng_limit           (eng_limit),
      .eng_prior_valid     (eng_prior_valid),
      .eng_prior_speed     (eng_prior_speed),
      .eng_prior_yaw       (eng_prior_yaw),
      .eng_usable          (eng_usable),
      .eng_vel             (eng_vel),
      .eng_info            (eng_info),
      .eng_pred            (eng_pred),
      .eng_kind            (eng_kind),
      .eng_vert            (eng_vert),
      .eng_geom            (eng_geom),
      .eng_corr            (eng_corr),
      .eng_gjob_start      (eng_gjob_start),
      .eng_gjob_kind       (eng_gjob_kind),
      .eng_gjob_sensor     (eng_gjob_sensor),
      .eng_gjob_count      (eng_gjob_count),
      .eng_gjob_enough     (eng_gjob_enough),
      .eng_gjob_held       (eng_gjob_held),
      .eng_gjob_sums       (eng_gjob_sums),
      .eng_gjob_planes     (eng_gjob_planes),
      .eng_gjob_held_all   (eng_gjob_held_all),
      .eng_gnd_noise       (eng_gnd_noise),
      .eng_gnd_suspect     (eng_gnd_suspect),
      .eng_ground_z        (eng_ground_z),
      .eng_mount           (eng_mount),
      .eng_gnd_frame       (eng_gnd_frame),
      .eng_gnd_rows        (eng_gnd_rows),
      .eng_gnd_sigma       (eng_gnd_sigma),
      .eng_gnd_gate        (eng_gnd_gate),
      .eng_busy            (eng_busy),
      .eng_done            (eng_done),
      .eng_res_valid       (eng_res_valid),
      .eng_res_sensor      (eng_res_sensor),
      .eng_res_updated     (eng_res_updated),
      .eng_res_gated       (eng_res_gated),
      .eng_res_prior_ref   (eng_res_prior_ref),
      .eng_res_alat_refused(eng_res_alat_refused),
      .eng_res_observed    (eng_res_observed),
      .eng_res_beyond      (eng_res_beyond),
      .eng_res_target      (eng_res_target),
      .eng_res_gnd_updated (eng_res_gnd_updated),
      .eng_res_gnd_gated   (eng_res_gnd_gated),
      .eng_gjob_done       (eng_gjob_done),
      .eng_gjob_valid      (eng_gjob_valid),
      .eng_gjob_plane      (eng_gjob_plane),
      .eng_gjob_held_out   (eng_gjob_held_out),
      .eng_gjob_words      (eng_gjob_words),
      .eng_gjob_road       (eng_gjob_road),
      .eng_gjob_suspect    (eng_gjob_suspect),
      .eng_gjob_ref        (eng_gjob_ref),
      .eng_gjob_rows       (eng_gjob_rows)
  );

  // Clock at 360 MHz and a cycle watchdog
  longint cycles;
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  // Results of a step as they come, with the ground bits of a ground frame's step
  typedef struct {
    logic [2:0]  sensor;
    logic        updated;
    logic        gated;
    logic        prior_ref;
    logic        alat_refused;
    logic [2:0]  observed;
    logic [2:0]  beyond;
    logic [47:0] target;
    logic        gnd_updated;
    logic        gnd_gated;
  } result_t;

  result_t got[$];

  always @(posedge clk) begin
    if (eng_res_valid) begin
      got.push_back('{eng_res_sensor, eng_res_updated, eng_res_gated, eng_res_prior_ref, eng_res_alat_refused,
                    eng_res_observed, eng_res_beyond, eng_res_target, eng_res_gnd_updated, eng_res_gnd_gated});
    end
  end

  int errors;
  int fd;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %s", text);
  endtask

  // Read the inputs of a frame
  task automatic read_frame(output logic [S-1:0] clear);
    logic [ 31:0] value[15];
    logic [255:0] field[ 8];
    for (int k = 0; k < 15; k++) void'($fscanf(fd, "%h", value[k]));
    clear = value[0][S-1:0];
    eng_sensor_count = value[1][2:0];
    eng_fit3d = value[2][0];
    eng_apply = value[3][0];
    eng_forget = value[4][3:0];
    eng_sigma = value[5][23:0];
    eng_gate = value[6][15:0];
    eng_eps = value[7][23:0];
    eng_var_thr = value[8][23:0];
    eng_alat = value[9][15:0];
    eng_min_speed = value[10][15:0];
    eng_limit = value[11][14:0];
    eng_prior_valid = value[12][0];
    eng_prior_speed = value[13][19:0];
    eng_prior_yaw = value[14][19:0];
    for (int s = 0; s < S; s++) begin
      for (int k = 0; k < 8; k++) void'($fscanf(fd, "%h", field[k]));
      eng_usable[s] = field[0][0];
      eng_vel[s*60+:60] = field[1][59:0];
      eng_info[s*6*FW+:6*FW] = field[2][6*FW-1:0];
      eng_pred[s*CAL_PRED_W+:CAL_PRED_W] = field[3][CAL_PRED_W-1:0];
      eng_kind[s*2+:2] = field[4][1:0];
      eng_vert[s] = field[5][0];
      eng_geom[s*CAL_GEOM_W+:CAL_GEOM_W] = field[6][CAL_GEOM_W-1:0];
      eng_corr[s*CAL_CORR_W+:CAL_CORR_W] = field[7][CAL_CORR_W-1:0];
      // Leave the values of a sensor without a reference undefined, as a unit may hold them
      if ($test$plusargs("x_unused") && (s >= eng_sensor_count || !eng_usable[s] || eng_kind[s*2+:2] == 2'd0)) begin
        eng_vel[s*60+:60] = 'x;
        eng_info[s*6*FW+:6*FW] = 'x;
        eng_pred[s*CAL_PRED_W+:CAL_PRED_W] = 'x;
        eng_geom[s*CAL_GEOM_W+:CAL_GEOM_W] = 'x;
      end
    end
  endtask

  // Compare the results and the state with the model's
  task automatic check_frame(input int frame, input bit with_ground);
    int count;
    logic [47:0] value[10];
    logic [FW-1:0] word;
    void'($fscanf(fd, "%h", count));
    if (got.size() != count) fail($sformatf("frame %0d: %0d results for %0d sensors", frame, got.size(), count));
    for (int k = 0; k < count; k++) begin
      for (int f = 0; f < (with_ground ? 10 : 8); f++) void'($fscanf(fd, "%h", value[f]));
      if (k < got.size()) begin
        result_t r = got[k];
        if (!with_ground) begin
          value[8] = 48'd0;
          value[9] = 48'd0;
        end
        if ({r.gnd_updated, r.gnd_gated} !== {value[8][0], value[9][0]}) begin
          fail($sformatf("frame %0d sensor %0d: ground bits %0d %0d, model %0d %0d", frame, value[0], r.gnd_updated,
                         r.gnd_gated, value[8], value[9]));
        end
        if ({r.sensor, r.updated, r.gated, r.prior_ref, r.alat_refused, r.observed, r.beyond, r.target} !==
            {value[0][2:0], value[1][0], value[2][0], value[3][0], value[4][0], value[5][2:0], value[6][2:0],
             value[7]}) begin
          fail($sformatf(
               "frame %0d sensor %0d: result %0d %0d %0d %0d %0d %0d %h, model %0d %0d %0d %0d %0d %0d %h",
               frame,
               value[0],
               r.updated,
               r.gated,
               r.prior_ref,
               r.alat_refused,
               r.observed,
               r.beyond,
               r.target,
               value[1],
               value[2],
               value[3],
               value[4],
               value[5],
               value[6],
               value[7]
               ));
        end
      end
    end
    got.delete();
    for (int s = 0; s < S; s++) begin
      for (int w = 0; w < STATE_WORDS; w++) begin
        void'($fscanf(fd, "%h", word));
        if (state_word(s * STATE_WORDS + w) !== word) begin
          fail($sformatf(
               "frame %0d sensor %0d state word %0d: %h, model %h", frame, s, w, state_word(s * STATE_WORDS + w), word
               ));
        end
      end
    end
  endtask

  function automatic logic [FW-1:0] state_word(input int index);
    logic [FW-1:0] value;
    value = 'x;
    for (int k = 0; k < S * STATE_WORDS; k++) begin
      if (k == index) value = u_dut.u_engine.u_regfile.frf_word[k];
    end
    return value;
  endfunction

  // Run a ground job and compare its results with the model's
  longint most_job[3];
  int jobs;

  task automatic run_job();
    logic [  7:0] kind;
    logic [  7:0] sensor;
    logic [ 15:0] count;
    logic [  7:0] enough;
    logic [  7:0] held;
    logic [479:0] sums;
    logic [  7:0] planes;
    logic [ 15:0] held_all;
    logic [255:0] want[8];
    longint start;
    int wait_cycles;
    void'($fscanf(fd, "%h %h %h %h %h %h %h %h", kind, sensor, count, enough, held, sums, planes, held_all));
    for (int f = 0; f < 8; f++) void'($fscanf(fd, "%h", want[f]));
    eng_gjob_kind = kind[1:0];
    eng_gjob_sensor = sensor[2:0];
    eng_gjob_count = count[12:0];
    eng_gjob_enough = enough[0];
    eng_gjob_held = held[1:0];
    eng_gjob_sums = sums;
    eng_gjob_planes = planes[S-1:0];
    eng_gjob_held_all = held_all[2*S-1:0];
    eng_gjob_start <= 1'b1;
    @(posedge clk);
    eng_gjob_start <= 1'b0;
    start = cycles;
    wait_cycles = 0;
    while (!eng_gjob_done && wait_cycles < JOB_WAIT) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!eng_gjob_done) fail($sformatf("job %0d: no end in %0d cycles", jobs, JOB_WAIT));
    if (eng_done) fail($sformatf("job %0d: the end of a job shows as the end of a step", jobs));
    if (enough[0] && cycles - start > most_job[kind]) most_job[kind] = cycles - start;
    @(posedge clk);
    if ({eng_gjob_valid, eng_gjob_plane, eng_gjob_held_out, eng_gjob_words, eng_gjob_road, eng_gjob_suspect,
         eng_gjob_ref, eng_gjob_rows} !== {want[0][0], want[1][53:0], want[2][1:0], want[3][143:0], want[4],
                                           want[5][S-1:0], want[6][S-1:0], want[7][2*S-1:0]}) begin
      fail($sformatf("job %0d kind %0d sensor %0d: valid %0d plane %h held %0d words %h road %h sus %h ref %h rows %h",
                     jobs, kind, sensor, eng_gjob_valid, eng_gjob_plane, eng_gjob_held_out, eng_gjob_words,
                     eng_gjob_road, eng_gjob_suspect, eng_gjob_ref, eng_gjob_rows));
      fail($sformatf("job %0d model: valid %0d plane %h held %0d words %h road %h sus %h ref %h rows %h", jobs,
                     want[0][0], want[1][53:0], want[2][1:0], want[3][143:0], want[4], want[5][S-1:0],
                     want[6][S-1:0], want[7][2*S-1:0]));
    end
    jobs++;
  endtask

  // Run the frames of the file
  initial begin
    string tag;
    int frame;
    int wait_cycles;
    longint start;
    longint most;
    longint most_ground;
    bit with_ground;
    logic [S-1:0] clear;
    logic [767:0] mount;
    logic [31:0] setting[3];
    cycles = 0;
    errors = 0;
    frame = 0;
    most = 0;
    most_ground = 0;
    jobs = 0;
    most_job = '{0, 0, 0};
    rst_n = 1'b0;
    eng_start = 1'b0;
    eng_clear = '0;
    eng_clear_valid = 1'b0;
    eng_gjob_start = 1'b0;
    eng_gjob_kind = '0;
    eng_gjob_sensor = '0;
    eng_gjob_count = '0;
    eng_gjob_enough = 1'b0;
    eng_gjob_held = '0;
    eng_gjob_sums = '0;
    eng_gjob_planes = '0;
    eng_gjob_held_all = '0;
    eng_gnd_noise = '0;
    eng_gnd_suspect = '0;
    eng_ground_z = '0;
    eng_mount = '0;
    eng_gnd_frame = 1'b0;
    eng_gnd_rows = '0;
    eng_gnd_sigma = '0;
    eng_gnd_gate = '0;
    fd = $fopen("frames.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: frames.txt is missing");
      $finish;
    end
    repeat (4) @(posedge clk);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag == "D" || tag == "DG") begin
        // Reset between drives, and the job settings of a ground drive
        if (tag == "DG") begin
          void'($fscanf(fd, "%h %h %h %h", setting[0], setting[1], setting[2], mount));
          eng_gnd_noise = setting[0][15:0];
          eng_gnd_suspect = setting[1][11:0];
          eng_ground_z = setting[2][15:0];
          eng_mount = mount[48*S-1:0];
        end
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);
        continue;
      end
      if (tag == "P") begin
        run_job();
        continue;
      end
      with_ground = tag == "G";
      eng_gnd_frame = with_ground;
      if (with_ground) begin
        void'($fscanf(fd, "%h %h %h", setting[0], setting[1], setting[2]));
        eng_gnd_sigma = setting[0][23:0];
        eng_gnd_gate = setting[1][15:0];
        eng_gnd_rows = setting[2][2*S-1:0];
      end
      read_frame(clear);
      if (clear != '0) begin
        eng_clear <= clear;
        eng_clear_valid <= 1'b1;
        @(posedge clk);
        eng_clear_valid <= 1'b0;
      end
      eng_start <= 1'b1;
      @(posedge clk);
      eng_start <= 1'b0;
      start = cycles;
      wait_cycles = 0;
      while (!eng_done && wait_cycles < STEP_WAIT) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!eng_done) fail($sformatf("frame %0d: no end of the step in %0d cycles", frame, STEP_WAIT));
      if (with_ground && cycles - start > most_ground) most_ground = cycles - start;
      if (!with_ground && cycles - start > most) most = cycles - start;
      @(posedge clk);
      check_frame(frame, with_ground);
      frame++;
      if (frame % 20 == 0) $display("hem_cal_engine_tb: %0d frames, most cycles %0d, errors %0d", frame, most, errors);
    end
    $display("hem_cal_engine_tb: %0d frames, most cycles of a step %0d", frame, most);
    if (jobs > 0) begin
      $display("hem_cal_engine_tb: %0d ground jobs, most cycles of pass 1 %0d, pass 2 %0d, fused %0d", jobs,
               most_job[0], most_job[1], most_job[2]);
      $display("hem_cal_engine_tb: most cycles of a step with ground rows %0d", most_ground);
    end
    if ($test$plusargs("budget") && most_ground >= GROUND_STEP_LIMIT) begin
      fail($sformatf("a step of six sensors with ground rows took %0d cycles, the limit is under %0d", most_ground,
                     GROUND_STEP_LIMIT));
    end
    if ($test$plusargs("budget") && most >= STEP_LIMIT) begin
      fail($sformatf("a step of six sensors in 3-D took %0d cycles, the limit is under %0d", most, STEP_LIMIT));
    end
    if (errors == 0 && frame > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d frames", errors, frame);
    $finish;
  end

endmodule
