  // EWMA TIME CONSTANTS
  //
  // The command is held at P8 by QOS_FLOOR and VMAX, and the temperature and the events per cycle
  // are fixed, so P1us is constant between load steps. The time constant of each average is
  // measured from its register reads alone, as the number of windows after a step until the output
  // has covered 1 - 1/e of the distance from its value before the step to the new input.

  localparam logic [31:0] EWMA_EST_K_RESET = 32'h0001_3963;
  localparam logic [31:0] EWMA0_RESET = 32'hA306_C2E5;  // M_p10 49893, M_p100 41734
  localparam logic [31:0] EWMA1_RESET = 32'hC2E5_8302;  // M_p1ms 33538, M_util 49893
  localparam int EWMA_OUTS = 5;  // P1us, P10, P100, P1ms, U10
  localparam int EWMA_LOAD_LOW = 32;  // events per cycle
  localparam int EWMA_LOAD_HIGH = 320;
  localparam int EWMA_READ_OFFSET = 80;  // after the window end, past the 64-cycle latency
  localparam real EWMA_FRACTION = 1.0 - 1.0 / 2.718281828459045;

  logic [11:0] ewma_addr[EWMA_OUTS] = '{
      ALB_POWER_1US,
      ALB_POWER_10US,
      ALB_POWER_100US,
      ALB_POWER_1MS,
      ALB_UTIL
  };
  string ewma_name[EWMA_OUTS] = '{"P1us", "P10", "P100", "P1ms", "U10"};

  typedef int ewma_row_t[EWMA_OUTS];

  // Results of window k, read once they are visible
  task automatic ewma_read_window(input longint k, output ewma_row_t row);
    logic [31:0] data;
    longint due = alb_model_s0() + 400 * (k + 1) + EWMA_READ_OFFSET;
    require(alb_model_cycle() <= due, $sformatf("window %0d read late", k));
    wait_model_cycle(due);
    for (int f = 0; f < EWMA_OUTS; f++) begin
      apb_read(ewma_addr[f], data);
      row[f] = (f == 4) ? int'(data[15:0]) : int'(data[19:0]);
    end
  endtask

  // Window whose results are visible now
  function automatic longint ewma_window_now();
    return (alb_model_cycle() - alb_model_s0() - EWMA_READ_OFFSET) / 400 - 1;
  endfunction

  // Windows until output f first covers the fraction of the step from its value before window
  // first towards its input, constant from window first on; 0 if it never does
  function automatic int ewma_crossing(ewma_row_t rows[$], int first, int f, int value);
    real origin = real'(rows[first-1][f]);
    real target = origin + EWMA_FRACTION * (real'(value) - origin);
    for (int n = 1; first - 1 + n < rows.size(); n++) begin
      if (real'(rows[first-1+n][f]) >= target) return n;
    end
    return 0;
  endfunction

  // Window in which the exact EWMA of a coefficient first covers 1 - 1/e of a step, the time
  // constant rounded up
  function automatic int ewma_tau_window(int shift, int coeff);
    real tau = -1.0 / $ln(1.0 - real'(coeff) / (2.0 ** (shift + 16)));
    int  n = int'(tau);
    while (real'(n) < tau) n++;
    while (real'(n - 1) >= tau) n--;
    return n;
  endfunction

  // The input of U10 is a quarter of the events of a window
  function automatic int ewma_input(ewma_row_t rows[$], int first, int f);
    return (f == 4) ? 100 * event_sum : rows[first][0];
  endfunction

  // The crossing must fall between windows low and high
  task automatic ewma_check_tau(ewma_row_t rows[$], int first, int f, int low, int high);
    int value = ewma_input(rows, first, f);
    int n = ewma_crossing(rows, first, f, value);
    string reached = $sformatf("after %0d windows", n);
    if (n == 0) reached = $sformatf("not within %0d windows", rows.size() - first);
    $display("[%s] %s: %0d to %0d, 1 - 1/e reached %s, expected after %0d to %0d", test_name,
             ewma_name[f], rows[first-1][f], value, reached, low, high);
    require(n >= low && n <= high, $sformatf(
            "%s reached 1 - 1/e of its step %s, expected after %0d to %0d windows",
            ewma_name[f],
            reached,
            low,
            high
            ));
  endtask

  // Reset values, field widths and a write that is not committed
  task automatic ewma_registers();
    logic [31:0] data;
    phase = "EWMA register reset values";
    apb_read(ALB_EST_K, data);
    require(data == EWMA_EST_K_RESET, $sformatf("EST_K 0x%08h after reset", data));
    apb_read(ALB_EST_EWMA0, data);
    require(data == EWMA0_RESET, $sformatf("EST_EWMA0 0x%08h after reset", data));
    apb_read(ALB_EST_EWMA1, data);
    require(data == EWMA1_RESET, $sformatf("EST_EWMA1 0x%08h after reset", data));

    phase = "EWMA register fields";
    apb_write(ALB_EST_EWMA0, 32'hFFFF_FFFF);
    apb_read(ALB_EST_EWMA0, data);
    require(data == 32'hFFFF_FFFF, $sformatf("EST_EWMA0 reads 0x%08h after all ones", data));
    apb_write(ALB_EST_EWMA1, 32'h0000_0000);
    apb_read(ALB_EST_EWMA1, data);
    require(data == 32'h0000_0000, $sformatf("EST_EWMA1 reads 0x%08h after zero", data));
    apb_write(ALB_EST_EWMA0, EWMA0_RESET);
    apb_write(ALB_EST_EWMA1, EWMA1_RESET);
  endtask

  // Windows from the next one up to and including window last
  task automatic ewma_run(input longint last, inout ewma_row_t rows[$]);
    ewma_row_t row;
    for (longint k = rows.size(); k <= last; k++) begin
      ewma_read_window(k, row);
      rows.push_back(row);
    end
  endtask

  // Placeholders for the windows already past
  task automatic ewma_begin(inout ewma_row_t rows[$]);
    ewma_row_t none = '{default: -1};
    while (rows.size() <= ewma_window_now()) rows.push_back(none);
  endtask

  // The load changes a few cycles before window k, so that window k is the first one with the
  // new load in every cycle and window k - 1 has some of it
  task automatic ewma_step_load(input longint k, input int load, inout ewma_row_t rows[$]);
    ewma_run(k - 2, rows);
    wait_model_cycle(alb_model_s0() + 400 * k - 10);
    event_sum = load;
  endtask

  // First window to start at a period boundary at least the given number of windows away, so
  // the first window to take a commit requested before then
  function automatic longint ewma_boundary_window(input int windows);
    longint boundary = alb_model_last_boundary();
    while (boundary < alb_model_cycle() + windows * 400) boundary += 4000;
    return (boundary - alb_model_s0()) / 400;
  endfunction

  // First window from which P1us keeps the given value to the last window read
  function automatic int ewma_first_steady(ewma_row_t rows[$], int from, int value);
    int first = from;
    for (int k = from; k < rows.size(); k++) if (rows[k][0] != value) first = k + 1;
    return first;
  endfunction

  // long: run 1,000 windows past the step, so that P1ms reaches 1 - 1/e; otherwise P1ms is judged
  // by the time constant fitted at the last window
  task automatic test_ewma_tau(input logic long);
    ewma_row_t rows[$];
    longint step, held;
    int first, high, low, last;
    real fraction, fitted;
    logic [31:0] data;
    max_cycles = long ? 700_000 : 300_000;
    start_common(4);
    tel_ready_pct = 100;
    plant_temp = 12'd800;
    event_sum = EWMA_LOAD_LOW;
    ewma_registers();

    phase = "EWMA load held at P8";
    apb_write(ALB_QOS_FLOOR, 8);
    vmax_limit(140);
    wait_command(8, 20000);
    wait_settled(20000);
    ewma_begin(rows);
    step = ewma_window_now() + 40;
    ewma_step_load(step, EWMA_LOAD_HIGH, rows);

    phase = "EWMA step response";
    ewma_run(step + (long ? 1015 : 210), rows);
    low   = rows[step-2][0];
    first = ewma_first_steady(rows, int'(step), rows[rows.size()-1][0]);
    high  = rows[first][0];
    require(first == step && low == rows[step-12][0] && low < high, $sformatf(
            "P1us not constant around the step: %0d, then %0d from window %0d", low, high, first));
    ewma_check_tau(rows, first, 1, 9, 11);
    ewma_check_tau(rows, first, 2, 99, 101);
    ewma_check_tau(rows, first, 4, 9, 11);
    if (long) begin
      ewma_check_tau(rows, first, 3, 990, 1010);
    end else begin
      last = rows.size() - 1;
      fraction = real'(rows[last][3] - rows[first-1][3]) / real'(high - rows[first-1][3]);
      fitted = -real'(last - first + 1) / $ln(1.0 - fraction);
      $display(
          "[%s] P1ms: %0d to %0d, %.4f of the step after %0d windows, fitted time constant %.1f",
          test_name, rows[first-1][3], high, fraction, last - first + 1, fitted);
      require(fitted >= 990.0 && fitted <= 1010.0, $sformatf(
              "P1ms time constant fitted at %.1f windows, expected 1000 +- 10", fitted));
    end

    // M = 0 for every average, committed five windows after the load falls. From the commit
    // boundary on all four outputs must hold.
    phase = "EWMA held by M = 0";
    held  = ewma_boundary_window(8);
    step  = held - 5;
    ewma_step_load(step, EWMA_LOAD_LOW, rows);
    apb_write(ALB_EST_EWMA0, 32'h0);
    apb_write(ALB_EST_EWMA1, 32'h0);
    commit();
    ewma_run(held + 20, rows);
    require(alb_model_last_boundary() - alb_model_s0() >= 400 * held, "no period boundary passed");
    apb_read(ALB_CTRL, data);
    require(data[0] == 1'b0, "COMMIT_REQ still set after the boundary");
    for (int f = 1; f < EWMA_OUTS; f++) begin
      require(rows[held-1][f] != rows[held-2][f], $sformatf(
              "%s did not move in the last window before the commit", ewma_name[f]));
      for (longint k = held; k <= held + 20; k++) begin
        require(rows[k][f] == rows[held-1][f], $sformatf(
                "%s moved to %0d in window %0d with M = 0 (held %0d)",
                ewma_name[f],
                rows[k][f],
                k,
                rows[held-1][f]
                ));
      end
    end

    // A committed coefficient for a P10 of 19.9999 windows and the reset ones for the rest. The
    // outputs are truncated to 1 mW, so the crossing may come one window from the exact one.
    phase = "EWMA coefficient for 20 windows";
    step  = ewma_boundary_window(2) + 2;
    apb_write(ALB_EST_EWMA0, (EWMA0_RESET & 32'hFFFF_0000) | 32'd25570);
    apb_write(ALB_EST_EWMA1, EWMA1_RESET);
    commit();
    ewma_step_load(step, EWMA_LOAD_HIGH, rows);
    ewma_run(step + 30, rows);
    first = ewma_first_steady(rows, int'(step), rows[rows.size()-1][0]);
    require(first == step, $sformatf("P1us not constant from window %0d", step));
    ewma_check_tau(rows, first, 1, ewma_tau_window(3, 25570) - 1, ewma_tau_window(3, 25570) + 1);
    ewma_check_tau(rows, first, 4, 9, 11);
  endtask
