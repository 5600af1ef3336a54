  // COUNTER SATURATION TESTS

  // Start values are deposited into the counter registers with a nonblocking write at a falling
  // edge, and the same value into the model, so that both count on from one state.
  import "DPI-C" function void alb_model_deposit_hist(
    input int     bin,
    input longint count
  );
  import "DPI-C" function void alb_model_deposit_evt_drops(
    input int total,
    input int since_overflow
  );
  import "DPI-C" function void alb_model_deposit_tel_drops(input int drops);

  localparam longint HIST_MAX = 64'h0000_FFFF_FFFF_FFFF;
  localparam logic [31:0] ALB_ST_HIST_OVF = 32'h40;
  localparam int EVT_DROPS_MAX = 16'hFFFF;
  localparam int TEL_DROPS_MAX = 255;

  // A netlist has no such registers, so there a deposit fails the test.
`ifdef TB_RTL_DEPOSIT
  task automatic deposit_hist(input int bin, input longint count);
    @(negedge clk);
    u_dut.u_regs.u_hist.lo_r[bin] <= count[31:0];
    u_dut.u_regs.u_hist.hi_r[bin] <= count[47:32];
    alb_model_deposit_hist(bin, count);
  endtask

  task automatic deposit_evt_drops(input int total, input int since_overflow);
    @(negedge clk);
    u_dut.u_regs.u_evlog.drops_r   <= 16'(total);
    u_dut.u_regs.u_evlog.ovf_cnt_r <= 16'(since_overflow);
    alb_model_deposit_evt_drops(total, since_overflow);
  endtask

  task automatic deposit_tel_drops(input int drops);
    @(negedge clk);
    u_dut.u_btport.drops_r <= 8'(drops);
    alb_model_deposit_tel_drops(drops);
  endtask
`else
  task automatic deposit_hist(input int bin, input longint count);
    require(1'b0, "histogram deposit needs the RTL hierarchy");
  endtask

  task automatic deposit_evt_drops(input int total, input int since_overflow);
    require(1'b0, "drop counter deposit needs the RTL hierarchy");
  endtask

  task automatic deposit_tel_drops(input int drops);
    require(1'b0, "telemetry drop deposit needs the RTL hierarchy");
  endtask
`endif

  task automatic read_bin(input int bin, output longint count, output logic overflow);
    logic [31:0] low, high;
    apb_read(ALB_HIST_LO0 + 12'(8 * bin), low);
    apb_read(ALB_HIST_LO0 + 12'(8 * bin + 4), high);
    count = {high[15:0], low};
    overflow = high[31];
  endtask

  task automatic expect_bin(input int bin, input longint low_bound, input longint high_bound,
                            input logic overflow);
    longint count;
    logic   seen_overflow;
    read_bin(bin, count, seen_overflow);
    require(count >= low_bound && count <= high_bound && seen_overflow == overflow, $sformatf(
            "bin %0d reads 0x%012h overflow %0b, expected 0x%012h to 0x%012h overflow %0b",
            bin,
            count,
            seen_overflow,
            low_bound,
            high_bound,
            overflow
            ));
  endtask

  task automatic expect_status(input logic [31:0] bits, input logic set, input string what);
    logic [31:0] data;
    apb_read(ALB_STATUS, data);
    require(((data & bits) != 0) == set, $sformatf(
            "STATUS 0x%08h: %s %s", data, what, set ? "not set" : "set"));
  endtask

  // Settled P-state, droop level and throttle bins all count every cycle at P8.
  task automatic test_sat_hist();
    int            counting [3];
    longint        count;
    logic          overflow;
    logic   [31:0] data;
    start_common(4);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_QOS_FLOOR, 8);
    commit();
    wait_command(8, 10000);
    wait_settled(20000);
    wait_cycles(200);
    apb_write(ALB_IRQ_EN, ALB_ST_HIST_OVF);
    counting = '{int'(settled_pstate), 16 + alb_model_droop_level(), 20 + int'(issue_throttle)};
    $display("[%s] counting bins %0d, %0d and %0d", test_name, counting[0], counting[1],
             counting[2]);

    phase = "histograms below saturation";
    for (int k = 0; k < 3; k++) deposit_hist(counting[k], HIST_MAX - 300 - 200 * k);
    deposit_hist(15, HIST_MAX - 2);
    for (int k = 0; k < 3; k++)
      expect_bin(counting[k], HIST_MAX - 300 - 200 * k, HIST_MAX - 1, 1'b0);
    expect_bin(15, HIST_MAX - 2, HIST_MAX - 2, 1'b0);
    expect_status(ALB_ST_HIST_OVF, 1'b0, "HIST_OVF before saturation");
    require(!irq, "o_irq high before saturation");

    phase = "histograms saturated";
    wait_cycles(1200);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], HIST_MAX, HIST_MAX, 1'b1);
    expect_bin(15, HIST_MAX - 2, HIST_MAX - 2, 1'b0);
    expect_status(ALB_ST_HIST_OVF, 1'b1, "HIST_OVF after saturation");
    require(irq, "o_irq low with HIST_OVF set and enabled");
    wait_cycles(3000);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], HIST_MAX, HIST_MAX, 1'b1);

    // The specification leaves open whether a saturated bin that keeps counting sets HIST_OVF
    // again after a W1C. This case runs on its own, compared with the model only.
    if ($test$plusargs("OVF_W1C")) begin
      phase = "HIST_OVF cleared while saturated bins count";
      apb_write(ALB_STATUS, ALB_ST_HIST_OVF);
      wait_cycles(20);
      apb_read(ALB_STATUS, data);
    end

    phase = "saturated histograms frozen";
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
    apb_write(ALB_STATUS, ALB_ST_HIST_OVF);
    wait_cycles(20);
    expect_status(ALB_ST_HIST_OVF, 1'b0, "HIST_OVF while frozen");
    require(!irq, "o_irq high after HIST_OVF was cleared while frozen");
    for (int k = 0; k < 3; k++) expect_bin(counting[k], HIST_MAX, HIST_MAX, 1'b1);

    phase = "clear while frozen";
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE | ALB_CTRL_HIST_CLEAR);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], 0, 0, 1'b0);
    expect_bin(15, 0, 0, 1'b0);
    apb_write(ALB_CTRL, 32'h0);
    wait_cycles(500);
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], 500, 1000, 1'b0);
    expect_status(ALB_ST_HIST_OVF, 1'b0, "HIST_OVF after a clear");
    apb_write(ALB_CTRL, 32'h0);

    phase = "clear while saturated bins count";
    for (int k = 0; k < 3; k++) deposit_hist(counting[k], HIST_MAX - 50);
    wait_cycles(300);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], HIST_MAX, HIST_MAX, 1'b1);
    apb_write(ALB_CTRL, ALB_CTRL_HIST_CLEAR);
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
    for (int k = 0; k < 3; k++) expect_bin(counting[k], 1, 40, 1'b0);
    apb_write(ALB_STATUS, ALB_ST_HIST_OVF);
    apb_write(ALB_CTRL, 32'h0);
    wait_cycles(1000);
    expect_status(ALB_ST_HIST_OVF, 1'b0, "HIST_OVF after a clear of saturated bins");

    phase = "carry into the high word";
    deposit_hist(counting[0], 64'h0000_00AB_FFFF_FF00);
    wait_cycles(600);
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
    expect_bin(counting[0], 64'h0000_00AC_0000_0000, 64'h0000_00AC_0000_0400, 1'b0);
    apb_write(ALB_CTRL, 32'h0);

    phase = "reset of saturated histograms";
    for (int k = 0; k < 3; k++) deposit_hist(counting[k], HIST_MAX - 20);
    wait_cycles(100);
    expect_bin(counting[1], HIST_MAX, HIST_MAX, 1'b1);
    reset_with_access(3, ALB_STATUS);
    apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
    for (int k = 0; k < 3; k++) begin
      read_bin(counting[k], count, overflow);
      require(count < 100 && !overflow, $sformatf(
              "bin %0d reads 0x%012h overflow %0b after reset", counting[k], count, overflow));
    end
    apb_write(ALB_CTRL, 32'h0);
    pulse_sync();
    wait_boot();
  endtask

  // A full log during a burst keeps the OVERFLOW record waiting, so both counters reach the top.
  task automatic evt_burst_round(input int cycles, input int deposit_at);
    for (int k = 0; k < cycles; k++) begin
      if (k == deposit_at) deposit_evt_drops(EVT_DROPS_MAX - 40, EVT_DROPS_MAX - 30);
      gsync = 1'b1;
      margin_level[0] = (k % 4 == 0) ? 10 : 32;
      reg_ilim = (k % 2 == 0);
      pwr_brake = (k % 2 == 1);
      @(negedge clk);
    end
    gsync = 1'b0;
    margin_level[0] = 32;
    reg_ilim = 1'b0;
    pwr_brake = 1'b0;
    wait_cycles(20);
  endtask

  task automatic drain_overflow(output int records, output int last_data);
    logic [31:0] data;
    int empty = 0;
    records   = 0;
    last_data = -1;
    for (int k = 0; k < 400 && empty < 2; k++) begin
      apb_read(ALB_EVT_LO, data);
      empty = (data[23:16] == 8'h00) ? empty + 1 : 0;
      if (data[23:16] == 8'(ALB_EVT_OVERFLOW)) begin
        records++;
        last_data = int'(data[15:0]);
      end
    end
    if (alb_model_evt_pending() != 0)
      mismatch("records predicted but not in the log", alb_model_evt_pending(), 0);
  endtask

  task automatic test_sat_evt_drops();
    logic [31:0] data;
    int records, overflow_data;
    start_common(4);
    tel_ready_pct = 100;
    brake_pstate_cfg = 15;
    apb_write(ALB_QOS_FLOOR, 15);
    apb_write(ALB_LIMIT_CFG, 32'hFFFF);
    apb_write(ALB_ILIM_CFG, 32'h0000_000F);
    apb_write(ALB_PEAK_CFG, 32'h0F00_EA60);
    apb_write(ALB_DROOP_REL, 32'h0001_0002);
    apb_write(ALB_THERM_CFG, 32'h4028_0020);
    commit();
    wait_command(15, 10000);
    wait_settled(20000);
    wait_cycles(500);
    drain_log();
    apb_write(ALB_IRQ_EN, ALB_ST_EVT_OVF);

    phase = "drop counters saturate in a burst";
    evt_burst_round(400, 200);
    apb_read(ALB_EVT_COUNT, data);
    require(data[7:0] == 8'd128 && data[31:16] == 16'(EVT_DROPS_MAX), $sformatf(
            "EVT_COUNT reads 0x%08h after the burst, expected 0x%04h0080", data, EVT_DROPS_MAX));
    expect_status(ALB_ST_EVT_OVF, 1'b1, "EVT_OVF after the burst");
    require(irq, "o_irq low with EVT_OVF set and enabled");
    wait_cycles(2000);
    apb_read(ALB_EVT_COUNT, data);
    require(data[31:16] == 16'(EVT_DROPS_MAX), "drop counter left saturation");
    drain_overflow(records, overflow_data);
    require(records >= 1 && overflow_data == EVT_DROPS_MAX, $sformatf(
            "%0d OVERFLOW records, the last with data 0x%04h, expected 0x%04h",
            records,
            overflow_data,
            EVT_DROPS_MAX
            ));
    apb_write(ALB_STATUS, ALB_ST_EVT_OVF);
    expect_status(ALB_ST_EVT_OVF, 1'b0, "EVT_OVF after W1C with the log drained");

    phase = "second burst with the total saturated";
    evt_burst_round(300, -1);
    apb_read(ALB_EVT_COUNT, data);
    require(data[31:16] == 16'(EVT_DROPS_MAX), "saturated drop counter moved in a second burst");
    expect_status(ALB_ST_EVT_OVF, 1'b1, "EVT_OVF after the second burst");
    drain_overflow(records, overflow_data);
    require(records >= 1 && overflow_data > 0 && overflow_data < EVT_DROPS_MAX, $sformatf(
            "%0d OVERFLOW records, the last with data 0x%04h, expected below saturation",
            records,
            overflow_data
            ));
    $display("[%s] drops in the second burst %0d", test_name, overflow_data);

    phase = "reset of saturated drop counters";
    reset_with_access(2, ALB_EVT_COUNT);
    apb_read(ALB_EVT_COUNT, data);
    require(data[31:16] == 0, $sformatf("EVT_COUNT reads 0x%08h after reset", data));
    pulse_sync();
    wait_boot();
  endtask

  // Telemetry is left untaken so that every decision drops the record before it.
  task automatic test_sat_tel_drops();
    logic [31:0] data;
    int          previous = TEL_DROPS_MAX - 5;
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_IRQ_EN, ALB_ST_TEL_DROP);
    wait_cycles(3000);
    wait_offset(500);
    phase = "telemetry drops from 250";
    deposit_tel_drops(TEL_DROPS_MAX - 5);
    tel_ready_pct = 0;
    for (int k = 0; k < 9; k++) begin
      wait_offset(100);
      apb_read(ALB_TEL_DROPS, data);
      require(int'(data) >= previous && int'(data) <= TEL_DROPS_MAX, $sformatf(
              "TEL_DROPS reads %0d after %0d, expected between them and %0d",
              data,
              previous,
              TEL_DROPS_MAX
              ));
      previous = int'(data);
    end
    require(previous == TEL_DROPS_MAX, $sformatf("TEL_DROPS reads %0d, not saturated", previous));
    require(tel_valid && tel_data.drops == 8'(TEL_DROPS_MAX), $sformatf(
            "telemetry record drops %0d, expected %0d", tel_data.drops, TEL_DROPS_MAX));
    expect_status(ALB_ST_TEL_DROP, 1'b1, "TEL_DROP with the counter saturated");
    require(irq, "o_irq low with TEL_DROP set and enabled");

    phase = "drop at saturation after a W1C";
    apb_write(ALB_STATUS, ALB_ST_TEL_DROP);
    expect_status(ALB_ST_TEL_DROP, 1'b0, "TEL_DROP after W1C");
    wait_offset(100);
    expect_status(ALB_ST_TEL_DROP, 1'b1, "TEL_DROP after a drop at saturation");
    apb_read(ALB_TEL_DROPS, data);
    require(data == 32'(TEL_DROPS_MAX), $sformatf("TEL_DROPS reads %0d at saturation", data));
    drain_log();

    phase = "telemetry taken again";
    tel_ready_pct = 100;
    wait_cycles(5000);
    apb_read(ALB_TEL_DROPS, data);
    require(data == 32'(TEL_DROPS_MAX), $sformatf("TEL_DROPS reads %0d, not held", data));

    phase = "reset of a saturated telemetry drop counter";
    reset_with_access(2, ALB_TEL_DROPS);
    apb_read(ALB_TEL_DROPS, data);
    require(data == 0, $sformatf("TEL_DROPS reads %0d after reset", data));
    pulse_sync();
    wait_boot();
  endtask
