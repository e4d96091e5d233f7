// Calibration records in the top-level testbench

  // Record region and the records written into it, in write order
  longint unsigned cal_base = 0;
  longint unsigned cal_size = 0;
  longint unsigned cal_rec_addr[$];
  int unsigned cal_rec_beats[$];
  logic [767:0] cal_rec_data[$];
  int unsigned cal_responses = 0;
  int unsigned cal_response_errors = 0;
  int unsigned cal_responses_base = 0;
  int unsigned cal_aw_before[$];

  function automatic bit in_cal_region(longint unsigned addr);
    return cal_size != 0 && addr >= cal_base && addr < cal_base + cal_size;
  endfunction

  function automatic void cal_capture(longint unsigned addr, int unsigned beats, logic [767:0] data);
    cal_rec_addr.push_back(addr);
    cal_rec_beats.push_back(beats);
    cal_rec_data.push_back(data);
  endfunction

  // Record responses seen before each write address since the last START
  function automatic void cal_clear_counters();
    cal_aw_before.delete();
    cal_responses_base = cal_responses;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) cal_aw_before.push_back(cal_responses - cal_responses_base);
  end

  always @(negedge clk) begin
    if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && u_mem.response_queue.size() > 0 &&
        in_cal_region(u_mem.response_queue[0].addr)) begin
      cal_responses++;
      if (m_axi_bresp[1]) cal_response_errors++;
    end
  end

  longint unsigned cal_step_longest = 0;

`ifndef HEM_NETLIST
  // Ego record address written over APB, and the one taken by the last accepted START
  localparam logic [11:0] ADDR_EGO_ADDR_LO = 12'h054;
  localparam logic [11:0] ADDR_EGO_ADDR_HI = 12'h058;
  logic [39:0] cal_ego_shadow = '0;
  logic [39:0] cal_ego_active = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cal_ego_shadow <= '0;
    else if (psel && penable && pwrite && pready && !pslverr) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (pstrb[lane] && paddr == ADDR_EGO_ADDR_LO) cal_ego_shadow[8*lane+:8] <= pwdata[8*lane+:8];
      end
      if (pstrb[0] && paddr == ADDR_EGO_ADDR_HI) cal_ego_shadow[39:32] <= pwdata[7:0];
    end
  end

  // Ends and lengths of the steps, and the read bursts allowed while a step runs
  bit cal_busy_before = 1'b0;
  longint unsigned cal_step_begin = 0;
  bit cal_frame_relabels = 1'b0;
  bit cal_frame_reads_over = 1'b0;
  bit cal_next_frame = 1'b0;
  string cal_read_reason;

  always @(negedge clk) begin
    if (u_dut.cal_busy === 1'b1 && !cal_busy_before) begin
      cal_step_begin = u_apb.cycle_count;
      cal_next_frame = 1'b0;
    end
    if (u_dut.cal_busy !== 1'b1 && cal_busy_before) begin
      event_cycle["calend"] = u_apb.cycle_count;
      if (u_apb.cycle_count - cal_step_begin > cal_step_longest)
        cal_step_longest = u_apb.cycle_count - cal_step_begin;
    end

    // Follow the frame: its relabel passes, the end of its reads, and the next START
    if (u_dut.frm_commit === 1'b1) begin
      cal_ego_active = cal_ego_shadow;
      cal_frame_relabels = 1'b0;
      cal_frame_reads_over = 1'b0;
      if (u_dut.cal_busy === 1'b1) cal_next_frame = 1'b1;
    end
    if (u_dut.fus_vote_valid === 1'b1) cal_frame_relabels = u_dut.fus_vote_out != 0;
    if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 && m_axi_awaddr === cal_ego_active)
      cal_frame_reads_over = 1'b1;
    if (u_dut.frm_done === 1'b1) cal_frame_reads_over = 1'b1;

    // Pass only a relabel read of the step's own frame. Those run beside fusion's tail and the step's
    // wait for the fused job, and they end before the frame's ego record. The next frame's reads wait
    // for the end of the step.
    if (m_axi_arvalid === 1'b1 && u_dut.cal_busy === 1'b1) begin
      cal_read_reason = "";
      if (cal_next_frame) cal_read_reason = "after the next START";
      else if (cal_frame_reads_over) cal_read_reason = "after the frame's ego record";
      else if (!cal_frame_relabels) cal_read_reason = "in a frame without relabel passes";
      if (cal_read_reason != "")
        score(1'b0, $sformatf(
              "read burst 0x%010h requested while a calibration step runs, %s", m_axi_araddr, cal_read_reason));
    end
    cal_busy_before = u_dut.cal_busy === 1'b1;
  end
`endif

  // First read burst after the last START, and the wait of a START
  longint unsigned cal_start_ar_kept = 0;

  always @(negedge clk) begin
    if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 &&
        (!event_cycle.exists("firstar") || event_cycle["firstar"] <= start_cycle))
      event_cycle["firstar"] = u_apb.cycle_count;
  end

  task automatic cal_start_ar(string mode, longint unsigned limit);
    longint unsigned waited;
    longint unsigned gap;
    waited = 0;
    while (!event_cycle.exists("firstar") || event_cycle["firstar"] <= start_cycle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("no read burst within %0d cycles of the START", limit));
        aborted = 1'b1;
        return;
      end
    end
    gap = event_cycle["firstar"] - start_cycle;
    if (mode == "keep") begin
      cal_start_ar_kept = gap;
      $display("[%0t] first read burst %0d cycles after a START that does not wait", $time, gap);
    end else begin
      $display("[%0t] first read burst %0d cycles after the START, %0d more than without a wait, limit %s", $time,
               gap, longint'(gap) - longint'(cal_start_ar_kept), mode);
      score(gap <= cal_start_ar_kept + mode.atoi(), $sformatf(
            "the START waited %0d cycles for the step, limit %s", longint'(gap) - longint'(cal_start_ar_kept), mode));
    end
  endtask

  function automatic string cal_flag_names(logic [7:0] bits);
    string text;
    string names[8];
    names = '{"OBS_YAW", "OBS_PITCH", "OBS_ROLL", "LIMIT", "UPDATED", "GATED", "PRIOR_REF", "ALAT_REFUSED"};
    text = "";
    for (int bit_index = 0; bit_index < 8; bit_index++) if (bits[bit_index]) text = {text, " ", names[bit_index]};
    return text;
  endfunction

  // Differing fields of a calibration read-out
  function automatic string cal_register_fields(logic [11:0] addr, logic [31:0] expected, logic [31:0] got);
    case (addr[4:0])
      5'h00, 5'h08:
      return $sformatf(" yaw %0d against %0d, pitch %0d against %0d", $signed(expected[15:0]),
                       $signed(got[15:0]), $signed(expected[31:16]), $signed(got[31:16]));
      5'h04, 5'h0C: return $sformatf(" roll %0d against %0d", $signed(expected[15:0]), $signed(got[15:0]));
      5'h10: return $sformatf(" differing%s", cal_flag_names(expected[7:0] ^ got[7:0]));
      default: return $sformatf(" %0d against %0d", expected, got);
    endcase
  endfunction

  // First differing field of a record beat
  function automatic string cal_beat_fields(logic [127:0] expected, logic [127:0] got);
    string names[6];
    names = '{"EST_YAW", "EST_PITCH", "EST_ROLL", "CORR_YAW", "CORR_PITCH", "CORR_ROLL"};
    for (int field = 0; field < 6; field++)
    if (expected[16*field+:16] != got[16*field+:16])
      return $sformatf("%s expected %0d got %0d", names[field], $signed(expected[16*field+:16]),
                       $signed(got[16*field+:16]));
    if (expected[103:96] != got[103:96])
      return $sformatf("FLAGS expected 0x%02h got 0x%02h, differing%s", expected[103:96], got[103:96],
                       cal_flag_names(expected[103:96] ^ got[103:96]));
    if (expected[127:112] != got[127:112])
      return $sformatf("UPDATES expected %0d got %0d", expected[127:112], got[127:112]);
    return $sformatf("reserved bits expected 0x%02h got 0x%02h", expected[111:104], got[111:104]);
  endfunction

  // Wait for record responses
  task automatic cal_wait(longint unsigned target, longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    while (cal_responses < target) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("%0d calibration record responses not seen within %0d cycles (%0d seen)", target,
                              limit, cal_responses));
        aborted = 1'b1;
        return;
      end
    end
    $display("[%0t] %0d calibration record responses (%0d errors)", $time, cal_responses, cal_response_errors);
  endtask

  // Compare the records written so far with the model's, in write order
  task automatic cal_check_records(string file);
    int fd;
    int index;
    int bad;
    longint unsigned addr;
    int unsigned beats;
    logic [127:0] expected[6];
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open expected calibration records %s", file));
      aborted = 1'b1;
      return;
    end
    index = 0;
    bad   = 0;
    while ($fscanf(fd, "%h %d", addr, beats) == 2) begin
      for (int beat = 0; beat < beats && beat < 6; beat++) void'($fscanf(fd, "%h", expected[beat]));
      if (index >= cal_rec_addr.size()) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH calibration record %0d (0x%010h) not written", $time, index, addr);
      end else if (cal_rec_addr[index] != addr || cal_rec_beats[index] != beats) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH calibration record %0d written at 0x%010h with %0d beats, expected 0x%010h with %0d",
                   $time, index, cal_rec_addr[index], cal_rec_beats[index], addr, beats);
      end else begin
        for (int beat = 0; beat < beats; beat++) begin
          logic [127:0] got;
          got = cal_rec_data[index][128*beat+:128];
          if (got !== expected[beat]) begin
            bad++;
            if (bad <= REPORT_LIMIT)
              $display("[%0t] MISMATCH calibration record %0d sensor %0d: %s", $time, index, beat,
                       cal_beat_fields(expected[beat], got));
          end
        end
      end
      index++;
    end
    $fclose(fd);
    if (cal_rec_addr.size() > index)
      $display("[%0t] MISMATCH %0d calibration records written, %0d expected", $time, cal_rec_addr.size(), index);
    score(bad == 0 && cal_rec_addr.size() == index, $sformatf(
          "calibration records: %0d wrong or missing, %0d of %0d written", bad, cal_rec_addr.size(), index));
    $display("[%0t] compared %0d calibration records of %s", $time, index, file);
  endtask

  // Script lines of the calibration tests; returns 0 for a line it does not know
  function automatic bit cal_known(string command);
    return command == "calregion" || command == "calclear" || command == "calwait" || command == "calrec" ||
        command == "busclear" || command == "startar" || command == "steplen";
  endfunction

  task automatic cal_run_line(string command, string line);
    string text;
    string word;
    longint unsigned a;
    longint unsigned b;
    int count;
    case (command)
      "calregion": begin
        count = $sscanf(line, "%s %h %h", text, a, b);
        cal_base = a;
        cal_size = b;
      end
      "calclear": begin
        cal_rec_addr.delete();
        cal_rec_beats.delete();
        cal_rec_data.delete();
        cal_responses = 0;
        cal_response_errors = 0;
        cal_responses_base = 0;
        cal_aw_before.delete();
      end
      "busclear": clear_bus_counters();
      "steplen": begin
        count = $sscanf(line, "%s %d", text, a);
        $display("[%0t] longest calibration step %0d cycles, limit %0d", $time, cal_step_longest, a);
        score(cal_step_longest > 0 && cal_step_longest < a, $sformatf(
              "longest calibration step %0d cycles, limit %0d", cal_step_longest, a));
      end
      "startar": begin
        count = $sscanf(line, "%s %s %d", text, word, a);
        cal_start_ar(word, a);
      end
      "calwait": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        cal_wait(a, b);
      end
      default: begin
        count = $sscanf(line, "%s %s", text, word);
        cal_check_records(word);
      end
    endcase
  endtask
