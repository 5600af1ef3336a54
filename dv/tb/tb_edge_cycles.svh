  // PATCH_CRC WRITTEN AROUND A+263 OF A CRC-ONLY CHECK

  longint crc_write_time = -1;  // i_gtime of the latest PATCH_CRC write access cycle

  always @(posedge clk)
    if (psel && penable && pready && pwrite && paddr == ALB_PATCH_CRC)
      crc_write_time = longint'(gtime);

  // PATCH_CRC holds the complement of the correct CRC (corrected) or the correct one (spoiled) and
  // is replaced by the other in A+offset. Only a write that completes by A+262 takes part.
  task automatic patch_crc_case(input logic header_good, input int offset);
    logic [31:0] header;
    logic [31:0] data;
    longint arm;
    logic match;
    string name = $sformatf("PATCH_CRC %s in A+%0d", header_good ? "spoiled" : "corrected", offset);
    phase = name;
    load_patch(0, header_good ? 0 : 1, 1'b0);
    apb_read(ALB_PATCH_CRC, header);
    arm = alb_model_cycle() + 40;
    arm_time = -1;
    crc_write_time = -1;
    apb_write_in(ALB_PATCH_CTRL, ALB_PATCH_ARM, arm);
    require(arm_time >= 0, "ARM write missed its cycle");
    apb_write_in(ALB_PATCH_CRC, ~header, arm + offset);
    require(crc_write_time >= 0 && crc_write_time - arm_time == offset, $sformatf(
            "PATCH_CRC write completed in A+%0d", crc_write_time - arm_time));
    wait_model_cycle(arm + 266);
    apb_read(ALB_PATCH_STATUS, data);
    match = offset <= 262 ? !header_good : header_good;
    require(data[5] == match && data[6] == !match, $sformatf(
            "PATCH_STATUS 0x%08h after %s", data, name));
    apb_read(ALB_PATCH_CRC, data);
    require(data == ~header, $sformatf(
            "PATCH_CRC 0x%08h, expected the written 0x%08h", data, ~header));
    if (match) wait_patch_state(PATCH_IDLE, 5000, data);
    wait_cycles(500);
  endtask

  task automatic test_patch_crc_a263();
    start_common(4);
    traffic = 1'b1;
    activity_max = 8;
    patch_crc_case(1'b0, 262);
    patch_crc_case(1'b0, 263);
    patch_crc_case(1'b1, 263);
    patch_crc_case(1'b1, 262);
    drain_log();
  endtask

  // STATUS.CFG_ERR OF A REFUSED COMMIT

  // As apb_read_in, and tells whether the access phase landed in the target cycle
  task automatic apb_read_landed(input logic [11:0] addr, input longint target,
                                 output logic [31:0] data, output logic landed);
    logic err;
    data = '0;
    apb_acquire();
    while (alb_model_cycle() < target - 2) @(negedge clk);
    landed = alb_model_cycle() == target - 2;
    if (landed) apb_cycle(1'b0, addr, '0, 4'h0, data, err);
    apb_busy = 1'b0;
  endtask

  // A table with P5 above P6 is refused at every period boundary with COMMIT_REQ set. The bit
  // shows in B+1, the cycle in which CFG_ERR is stamped.
  task automatic test_status_cfg_err();
    int offsets[] = '{1, 0, 2, 1};
    logic [31:0] entry;
    logic [31:0] data;
    logic landed;
    start_common(1);
    traffic = 1'b1;
    apb_read(ALB_PST_A0 + 12'(8 * 5), entry);
    apb_write(ALB_PST_A0 + 12'(8 * 5), 32'd200 | (32'd300 << 16));
    foreach (offsets[k]) begin
      longint boundary;
      phase = $sformatf("STATUS read in B+%0d of a refused commit", offsets[k]);
      wait_offset(100);
      apb_write(ALB_STATUS, ALB_ST_CFG_ERR);
      commit();
      boundary = alb_model_last_boundary() + 1000;
      apb_read_landed(ALB_STATUS, boundary + offsets[k], data, landed);
      require(landed, "STATUS read missed its cycle");
      require(data[0] == (offsets[k] >= 1), $sformatf(
              "STATUS reads 0x%08h in B+%0d of a refused commit", data, offsets[k]));
    end
    phase = "table restored";
    apb_write(ALB_PST_A0 + 12'(8 * 5), entry);
    commit();
    wait_cycles(1200);
    apb_read(ALB_STATUS, data);
    drain_log();
  endtask

  // PARITY EVENT OF A LOOKUP ABANDONED BY A RESTARTING SYNC

  longint sync_time = -1;  // i_gtime of the latest cycle with i_gsync high

  always @(posedge clk) if (gsync) sync_time = longint'(gtime);

  // Every period boundary B logs PARITY in B+9, as in parity_crc. A restarting sync S' in B+1 to
  // B+8 drops it, and from B+9 on it stands. S' then logs its own PARITY in S'+9.
  task automatic test_resync_parity();
    int offsets[] = '{9, 8, 10, 1, 15};
    start_common(1);
    tel_ready_pct = 100;
    activity_max = 0;
    phase = "patch with parity faults";
    load_patch(1, 0, 1'b1);
    wait_cycles(3000);
    foreach (offsets[k]) begin
      longint boundary;
      longint expected;
      int parity_record;
      phase = $sformatf("restarting sync in B+%0d", offsets[k]);
      wait_offset(100);
      drain_log();
      boundary = alb_model_last_boundary() + 1000;
      require(alb_model_cycle() < boundary, "log drain ran into the boundary of the sync");
      wait_model_cycle(boundary + offsets[k] - 1);
      pulse_sync();
      wait_cycles(1100);
      pop_records();
      expect_no_drops();
      expected = offsets[k] >= 9 ? sync_time - (offsets[k] - 9) : sync_time + 9;
      parity_record = find_record(EVT_PARITY, sync_time - 10);
      $display("[%s] sync in B+%0d at %0d: first PARITY at %0d", test_name, offsets[k], sync_time,
               parity_record >= 0 ? seq_record_time[parity_record] : -1);
      require(parity_record >= 0 && seq_record_time[parity_record] == expected, $sformatf(
              "first PARITY after the sync missing or not stamped %0d", expected));
    end
  endtask
