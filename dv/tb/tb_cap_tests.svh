  // CAP CONTROLLER UNDER A BINDING BUDGET
  //
  // Every cycle is compared against the model as in every tb_top test, APB reads included. The
  // tasks below add the checks that do not depend on the model: the ceiling is 15 and the cap
  // state holds while CAP_CFG.EN is clear, and the reset values of CAP_CFG, CAP_STATE and
  // POWER_BOX.
  //
  // The plant is deterministic: a fixed number of events per cycle (cap_load) and a constant
  // temperature, so that the power of each window depends on the settled P-state alone, and
  // POLICY_MIN = 15, so that the ceiling sets the command at every tick. With 64 events per cycle
  // and 800 (0x320) from the sensor the reset table gives P1us of about 2832, 3117, 3417, 3734
  // and 4067 mW at P2 to P6.

  import "DPI-C" function int alb_model_cap_state();
  import "DPI-C" function int alb_model_power_box();
  import "DPI-C" function int alb_model_cap_corr();

  localparam int CAP_LOAD = 64;
  localparam logic [31:0] CAP_CFG_RESET = 32'h0000_0081;  // EN, ESHIFT 8
  localparam logic [31:0] CAP_GAIN_RESET = 32'h6666_2000;  // KP 8192, KI 26214
  int cap_power[7] = '{0, 0, 2832, 3117, 3417, 3734, 4067};

  // Background reads of the cap registers, for the tests of this file only
  logic cap_traffic = 1'b0;
  logic [11:0] cap_traffic_addr[] = '{ALB_CAP_STATE, ALB_POWER_BOX, ALB_CAP_CFG, ALB_LIVE,
                                      ALB_POWER_100US, ALB_CAP_GAIN, ALB_CAP_CORR,
                                      ALB_PRED0 + 12'h08, ALB_PRED0 + 12'h0C, ALB_PRED0 + 12'h10};
  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (cap_traffic && rst_n) begin
        apb_read(cap_traffic_addr[$urandom_range(cap_traffic_addr.size()-1)], data);
        repeat ($urandom_range(40)) @(negedge clk);
      end
    end
  end

  typedef struct {
    int lo;  // CAP_STATE.LO
    int ceil;  // LIVE.CAP_CEIL
    int box;  // POWER_BOX
    logic [31:0] word;
  } cap_sample_t;

  function automatic string cap_text(cap_sample_t s);
    return $sformatf("lo %0d ceiling %0d P100B %0d", s.lo, s.ceil, s.box);
  endfunction

  // Until the model has stepped the next decision boundary (every one is a cap tick at PERIOD 4)
  task automatic wait_next_tick();
    longint b0 = alb_model_last_boundary();
    while (alb_model_last_boundary() == b0) @(negedge clk);
  endtask

  // Cap state after this tick's write-back (B+16), read at B+offset
  task automatic cap_read(input int offset, output cap_sample_t s);
    logic [31:0] data;
    wait_offset(offset);
    apb_read(ALB_CAP_STATE, data);
    s.word = data;
    s.lo = int'(data[3:0]);
    require(data[31:13] == '0, $sformatf("CAP_STATE reserved bits set: 0x%08h", data));
    apb_read(ALB_LIVE, data);
    s.ceil = int'(data[23:20]);
    apb_read(ALB_POWER_BOX, data);
    require(data[31:20] == '0, $sformatf("POWER_BOX above 20 bits: 0x%08h", data));
    s.box = int'(data[19:0]);
  endtask

  // One sample per cap tick
  task automatic cap_sample(output cap_sample_t s);
    wait_next_tick();
    cap_read(24, s);
  endtask

  task automatic cap_budget(input int mw);
    @(negedge clk);
    budget <= power_t'(mw);
    budget_valid <= 1'b1;
    @(negedge clk);
    budget_valid <= 1'b0;
  endtask

  // Budget between the powers of P-states lo and lo + 1, at a random share of the step
  function automatic int cap_pick_budget(int lo);
    int step = cap_power[lo+1] - cap_power[lo];
    return cap_power[lo] + step * $urandom_range(80, 20) / 100;
  endfunction

  task automatic cap_setup(input int budget_mw);
    max_cycles = 2_500_000;
    start_common(4);
    tel_ready_pct = 100;
    event_sum = CAP_LOAD;
    work_pend = 1'b1;  // windows without work pending would never teach the activity
    apb_write(ALB_POLICY_CFG, 32'h02F);  // POLICY_MIN 15: the ceiling sets the command
    commit();
    cap_budget(budget_mw);
  endtask

  // TESTS
  // EN cleared and set under a binding cap: the ceiling is 15 while EN is clear, lo and the
  // correction hold, and the loop steps on from them when EN is set again
  task automatic test_cap_en_toggle();
    cap_sample_t held, s;
    int corr;
    cap_setup(cap_pick_budget(2));
    cap_traffic = 1'b1;
    repeat (40) cap_sample(s);
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("EN cleared %0d", rep);
      repeat ($urandom_range(1, 7)) cap_sample(s);
      apb_write(ALB_CAP_CFG, CAP_CFG_RESET & ~32'h1);
      commit();
      wait_next_tick();
      cap_read(24, held);
      require(held.ceil == 15, $sformatf("ceiling %0d with EN clear", held.ceil));
      corr = alb_model_cap_corr();
      for (int t = 0; t < 5 + rep * 4; t++) begin
        cap_sample(s);
        require(s.lo == held.lo && s.ceil == 15, $sformatf(
                "EN clear: cap state moved from %s to %s", cap_text(held), cap_text(s)));
      end
      require(alb_model_cap_corr() == corr, "model correction moved with EN clear");
      phase = $sformatf("EN set again %0d", rep);
      apb_write(ALB_CAP_CFG, CAP_CFG_RESET);
      commit();
      repeat (12) cap_sample(s);
    end
    cap_traffic = 1'b0;
  endtask

  // Restarting sync in B+1..B+15 of a cap tick abandons the tick and leaves the cap state as it
  // was before B; a sync at B+16 or later abandons nothing
  task automatic test_cap_resync();
    cap_sample_t s;
    int offsets[8] = '{1, 15, 8, 16, 2, 14, 500, 3999};
    longint b;
    cap_setup(cap_pick_budget(3));
    repeat (40) cap_sample(s);
    for (int rep = 0; rep < 8; rep++) begin
      int off;
      off = offsets[rep];
      phase = $sformatf("restarting sync at B+%0d", off);
      cap_sample(s);
      wait_next_tick();
      b = alb_model_last_boundary();
      wait_model_cycle(b + off);
      gsync = 1'b1;
      @(negedge clk);
      gsync = 1'b0;
      wait_offset(24);
      cap_read(24, s);
      repeat (10) cap_sample(s);
    end
  endtask

  // CAP_CFG and CAP_GAIN committed at a cap tick: the tick of B uses them. Bits outside EN and
  // ESHIFT are written as ones and must read 0.
  task automatic test_cap_cfg_commit();
    cap_sample_t s;
    logic [31:0] data;
    logic [31:0] cfgs[6] = '{
        32'hFFFF_FF41,  // reserved bits written as ones
        32'h0000_0031,  // ESHIFT 3
        32'h0000_0040,  // EN clear
        32'h0000_0051,  // ESHIFT 5
        32'h01FF_0141,  // reserved bits 8 and 24:16
        32'h0000_0041  // ESHIFT 4
    };
    logic [31:0] gains[6] = '{
        32'h0060_0000,
        32'h0120_0100,
        32'h0060_0200,
        32'h0030_0040,
        32'h0060_0200,
        32'h0200_0000
    };
    cap_setup(cap_pick_budget(3));
    cap_traffic = 1'b1;
    repeat (40) cap_sample(s);
    for (int rep = 0; rep < 6; rep++) begin
      phase = $sformatf("CAP_CFG 0x%08h CAP_GAIN 0x%08h committed at a cap tick", cfgs[rep],
                        gains[rep]);
      cap_sample(s);
      apb_write(ALB_CAP_CFG, cfgs[rep]);
      apb_write(ALB_CAP_GAIN, gains[rep]);
      apb_read(ALB_CAP_CFG, data);
      require(data == (cfgs[rep] & 32'hF1), $sformatf(
              "CAP_CFG reads 0x%08h after a write of 0x%08h", data, cfgs[rep]));
      commit();
      wait_next_tick();
      cap_read(24, s);
      repeat (12) cap_sample(s);
    end
    cap_traffic = 1'b0;
  endtask

  // Reset under a binding cap, with a CAP_STATE or POWER_BOX read whose setup phase is the first
  // cycle after reset; the cap state and the boxcar start again from their reset values
  task automatic test_cap_reset();
    cap_sample_t s;
    logic [31:0] data;
    bit one_cycle = $test$plusargs("RESET1");  // resets of one cycle, else of two to four
    cap_setup(cap_pick_budget(2));
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("cap binding before reset %0d", rep);
      repeat ($urandom_range(20, 40)) cap_sample(s);
      wait_cycles($urandom_range(3990));
      phase = $sformatf("reset under the cap %0d", rep);
      reset_with_access(one_cycle ? 1 : $urandom_range(2, 4),
                        rep % 2 ? ALB_POWER_BOX : ALB_CAP_STATE);
      apb_read(ALB_CAP_STATE, data);
      require(data == 32'h00F, $sformatf("CAP_STATE 0x%08h after reset", data));
      apb_read(ALB_POWER_BOX, data);
      require(data == 0, $sformatf("POWER_BOX %0d after reset", data));
      apb_read(ALB_CAP_CFG, data);
      require(data == CAP_CFG_RESET, $sformatf("CAP_CFG 0x%08h after reset", data));
      wait_cycles(30);
      pulse_sync();
      wait_boot();
      apb_write(ALB_POLICY_CFG, 32'h02F);
      commit();
      cap_budget(cap_pick_budget(2 + rep % 3));
    end
    phase = "cap binding after the last reset";
    repeat (40) cap_sample(s);
  endtask

  // APB reads of CAP_STATE and POWER_BOX around the cycles their values change: CAP_STATE from
  // B+16 of a cap tick, POWER_BOX from S0+400(k+1)+72 of a block ending with window k

  task automatic test_cap_regs();
    cap_sample_t s;
    logic [31:0] data, prev;
    longint b, s0, k, t_box;
    int changes = 0;
    cap_setup(cap_pick_budget(3));
    // Two reads of one master are at least three cycles apart, so the last cycle of the old
    // value and the first of the new one are read on alternate ticks. The budget moves between
    // pairs so that lo changes at some of the ticks.
    for (int rep = 0; rep < 12; rep++) begin
      phase = $sformatf("CAP_STATE around B+16, %0d", rep);
      if (rep % 3 == 0) cap_budget(cap_pick_budget(2 + $urandom_range(3)));
      wait_next_tick();
      b = alb_model_last_boundary();
      apb_read_in(ALB_CAP_STATE, prev, b + (rep % 2 ? 12 : 15));
      apb_read_in(ALB_CAP_STATE, data, b + (rep % 2 ? 16 : 19));
      if (data[3:0] != prev[3:0]) changes++;
      phase = $sformatf("POWER_BOX around its result cycle, %0d", rep);
      s0 = alb_model_s0();
      k = (alb_model_cycle() - s0) / 400;
      k = k + ((8 - k % 10) + 10) % 10;  // window that ends the next block
      t_box = s0 + 400 * (k + 1) + 72;
      apb_read_in(ALB_POWER_BOX, prev, t_box - (rep % 2 ? 4 : 1));
      apb_read_in(ALB_POWER_BOX, data, t_box + (rep % 2 ? 0 : 3));
    end
    $display("[%s] CAP_STATE.LO changed across B+16 in %0d of 12 ticks", test_name, changes);
    phase = "reads in the first cycle after reset";
    wait_cycles($urandom_range(2000));
    reset_with_access(2, ALB_CAP_STATE);
    wait_cycles(5);
    reset_with_access(3, ALB_POWER_BOX);
    wait_cycles(5);
    reset_with_access(1, ALB_CAP_CFG);
    wait_cycles(30);
    pulse_sync();
    wait_boot();
    cap_traffic = 1'b1;
    apb_write(ALB_POLICY_CFG, 32'h02F);
    commit();
    cap_budget(cap_pick_budget(2));
    repeat (30) cap_sample(s);
    cap_traffic = 1'b0;
  endtask
