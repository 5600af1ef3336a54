// Random schedules, inputs and resets for two unit pairs, one with a direct link and one with four stages.
module tb_borrow_pair;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 1000000;
  localparam int N_INST = 2;
  localparam int N_PAIR = 2;
  localparam int GAP_MIN = 1;  // cycles from a boundary to the next exchange or boundary
  localparam int SPAN_END = XCHG_SAMPLE;

  logic clk = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  // SCHEDULE
  // The chip's schedule, and the one each instance sees. An instance follows the chip's
  // schedule from a sync that it sees out of reset until its next reset. Before that its own
  // scheduler runs unaligned or free, so it gets a random schedule of its own.
  logic gsync;
  logic xchg;
  logic bnd;
  logic bnd_cap;
  logic restart;

  logic [N_INST-1:0] unit_xchg[N_PAIR];
  logic [N_INST-1:0] unit_bnd[N_PAIR];
  logic [N_INST-1:0] unit_bnd_cap[N_PAIR];
  logic [N_INST-1:0] unit_restart[N_PAIR];

  // PER-PAIR INPUTS
  typedef struct packed {
    logic [N_INST-1:0]               rst_n;
    borrow_cfg_t [N_INST-1:0]        cfg;
    logic [N_INST-1:0]               cap_en;
    power_t [N_INST-1:0]             alloc_pend;
    logic [N_INST-1:0]               alloc_xfer;
    power_t [N_INST-1:0]             p10;
    power_t [N_INST-1:0]             p100;
    logic [N_INST-1:0][REASON_W-1:0] reason;
    link_msg_t                       outer_w;
    link_msg_t                       outer_e;
  } pair_in_t;

  pair_in_t                          drive [N_PAIR];
  lease_t   [N_PAIR-1:0][N_INST-1:0] lease;
  power_t   [N_PAIR-1:0][N_INST-1:0] alloc;

  // PAIRS
  alb_borrow_pair #(
      .LINK_STAGES(0)
  ) u_direct (
      .i_clk         (clk),
      .i_rst_n       (drive[0].rst_n),
      .i_gsync       (gsync),
      .i_xchg        (unit_xchg[0]),
      .i_bnd         (unit_bnd[0]),
      .i_bnd_cap     (unit_bnd_cap[0]),
      .i_restart     (unit_restart[0]),
      .i_cfg         (drive[0].cfg),
      .i_cap_en      (drive[0].cap_en),
      .i_alloc_pend  (drive[0].alloc_pend),
      .i_alloc_xfer  (drive[0].alloc_xfer),
      .i_p10         (drive[0].p10),
      .i_p100        (drive[0].p100),
      .i_cmd_reason  (drive[0].reason),
      .i_link_outer_w(drive[0].outer_w),
      .i_link_outer_e(drive[0].outer_e),
      .o_link_outer_w(),
      .o_link_outer_e(),
      .o_alloc       (alloc[0]),
      .o_alloc_mbox  (),
      .o_eff         (),
      .o_lease       (lease[0])
  );

  alb_borrow_pair #(
      .LINK_STAGES(4)
  ) u_long (
      .i_clk         (clk),
      .i_rst_n       (drive[1].rst_n),
      .i_gsync       (gsync),
      .i_xchg        (unit_xchg[1]),
      .i_bnd         (unit_bnd[1]),
      .i_bnd_cap     (unit_bnd_cap[1]),
      .i_restart     (unit_restart[1]),
      .i_cfg         (drive[1].cfg),
      .i_cap_en      (drive[1].cap_en),
      .i_alloc_pend  (drive[1].alloc_pend),
      .i_alloc_xfer  (drive[1].alloc_xfer),
      .i_p10         (drive[1].p10),
      .i_p100        (drive[1].p100),
      .i_cmd_reason  (drive[1].reason),
      .i_link_outer_w(drive[1].outer_w),
      .i_link_outer_e(drive[1].outer_e),
      .o_link_outer_w(),
      .o_link_outer_e(),
      .o_alloc       (alloc[1]),
      .o_alloc_mbox  (),
      .o_eff         (),
      .o_lease       (lease[1])
  );

  // STIMULUS
  function automatic borrow_cfg_t random_cfg();
    borrow_cfg_t c;

    c.borrow_en = $urandom_range(3) != 0;
    c.lend_en = $urandom_range(3) != 0;
    c.west_en = $urandom_range(4) != 0;
    c.east_en = $urandom_range(4) != 0;
    c.req = ($urandom_range(9) == 0) ? link_amt_t'($urandom) : link_amt_t'($urandom_range(3000));
    c.hyst = link_amt_t'($urandom_range(500));
    c.lend_margin = link_amt_t'($urandom_range(1000));
    c.lend_max = ($urandom_range(9) == 0) ? link_amt_t'($urandom) :
        link_amt_t'($urandom_range(4000));
    return c;
  endfunction

  // Mostly well above the lease amounts, sometimes below G_out, sometimes the reset value
  function automatic power_t random_alloc();
    case ($urandom_range(
        9
    ))
      0: return power_t'($urandom_range(2000));
      1: return '1;
      2: return power_t'($urandom);
      default: return power_t'(5000 + $urandom_range(20000));
    endcase
  endfunction

  function automatic power_t random_power(power_t alloc);
    if ($urandom_range(1) == 0) return power_t'($urandom_range(int'(alloc) / 2));
    return power_t'($urandom_range(30000));
  endfunction

  function automatic link_msg_t random_outer(int unsigned span);
    link_msg_t m;

    m = '0;
    if ($urandom_range(49) == 0) begin
      m.valid  = 1'b1;
      m.kind   = link_kind_e'($urandom_range(1));
      m.tag    = LINK_TAG_W'($urandom);
      m.amount = link_amt_t'($urandom_range(3000));
    end
    // A neighbour that answers on time, so that outer leases occur too
    if (span == SPAN_END - XCHG_GRANT && $urandom_range(3) == 0) begin
      m.valid  = 1'b1;
      m.kind   = LINK_GRANT;
      m.tag    = LINK_TAG_W'($urandom);
      m.amount = link_amt_t'($urandom_range(3000));
    end
    return m;
  endfunction

  int unsigned span;  // cycles since i_xchg, 0 outside an exchange
  int unsigned gap;  // cycles since the latest boundary
  int unsigned idle_left;  // idle cycles before the next event
  int unsigned reset_left[N_PAIR][N_INST];
  int unsigned reset_len[N_PAIR][N_INST];

  task automatic schedule_step();
    gsync   = 1'b0;
    xchg    = 1'b0;
    bnd     = 1'b0;
    bnd_cap = 1'b0;
    restart = 1'b0;

    if (span == SPAN_END) begin
      bnd     = 1'b1;
      bnd_cap = 1'b1;
      case ($urandom_range(
          15
      ))
        0: gsync = 1'b1;
        1: begin
          gsync   = 1'b1;
          restart = 1'b1;
        end
        default: ;
      endcase
    end else if (span != 0) begin
      if ($urandom_range(599) == 0) begin
        gsync   = 1'b1;
        bnd     = 1'b1;
        bnd_cap = 1'b1;
        restart = 1'b1;
      end
    end else if ($urandom_range(2999) == 0) begin
      // A restart may come at any time
      gsync   = 1'b1;
      bnd     = 1'b1;
      bnd_cap = 1'b1;
      restart = 1'b1;
    end else if (gap >= GAP_MIN) begin
      if (idle_left != 0) begin
        idle_left--;
      end else begin
        idle_left = $urandom_range(60);
        case ($urandom_range(
            19
        ))
          0, 1, 2: bnd = 1'b1;
          3: begin
            bnd     = 1'b1;
            bnd_cap = 1'b1;
          end
          4: begin
            gsync   = 1'b1;
            bnd     = 1'b1;
            bnd_cap = 1'b1;
          end
          default: xchg = 1'b1;
        endcase
      end
    end

    if (xchg) span = 1;
    else if (bnd) span = 0;
    else if (span != 0) span++;
    if (bnd) gap = 0;
    else gap++;
  endtask

  // Each instance's own schedule while it does not follow the chip's
  bit          follow  [N_PAIR]                                                            [N_INST];
  int unsigned own_span[N_PAIR]                                                            [N_INST];
  int unsigned own_gap [N_PAIR]                                                            [N_INST];
  int unsigned own_idle[N_PAIR]                                                            [N_INST];
  int unsigned own_xchg[N_PAIR];  // exchanges of an instance on its own schedule
  int unsigned realign [N_PAIR];  // syncs that realign one instance beside a following one

  task automatic unit_schedule_step(int p);
    for (int i = 0; i < N_INST; i++) begin
      logic x;
      logic b;
      logic c;
      logic r;

      x = 1'b0;
      b = 1'b0;
      c = 1'b0;
      r = 1'b0;
      if (follow[p][i]) begin
        x = xchg;
        b = bnd;
        c = bnd_cap;
        r = restart;
      end else if (gsync) begin
        // A sync is a cap tick for every scheduler, aligned or not. One inside an exchange of
        // a free-running scheduler restarts it.
        b = 1'b1;
        c = 1'b1;
        r = (own_span[p][i] != 0 && own_span[p][i] != SPAN_END) || $urandom_range(1) == 0;
      end else if (own_span[p][i] == SPAN_END) begin
        b = 1'b1;
        c = 1'b1;
      end else if (own_span[p][i] == 0 && own_gap[p][i] >= GAP_MIN) begin
        if (own_idle[p][i] != 0) begin
          own_idle[p][i]--;
        end else begin
          own_idle[p][i] = $urandom_range(80);
          case ($urandom_range(
              9
          ))
            0, 1: b = 1'b1;
            2: begin
              b = 1'b1;
              c = 1'b1;
            end
            default: x = 1'b1;
          endcase
        end
      end

      if (!drive[p].rst_n[i]) begin
        own_span[p][i] = 0;
      end else if (x) begin
        own_span[p][i] = 1;
        if (!follow[p][i]) own_xchg[p]++;
      end else if (b) begin
        own_span[p][i] = 0;
      end else if (own_span[p][i] != 0 && own_span[p][i] != SPAN_END) begin
        own_span[p][i]++;
      end
      if (b) own_gap[p][i] = 0;
      else own_gap[p][i]++;

      unit_xchg[p][i]    = x;
      unit_bnd[p][i]     = b;
      unit_bnd_cap[p][i] = c;
      unit_restart[p][i] = r;
    end

    // Alignment from the next cycle on
    if (gsync && drive[p].rst_n == '1 && follow[p][0] != follow[p][1]) realign[p]++;
    for (int i = 0; i < N_INST; i++) begin
      if (!drive[p].rst_n[i]) follow[p][i] = 1'b0;
      else if (gsync) follow[p][i] = 1'b1;
      if (follow[p][i]) own_span[p][i] = span;
    end
  endtask

  task automatic inputs_step(int p, bit change);
    for (int i = 0; i < N_INST; i++) begin
      if (reset_left[p][i] != 0) begin
        reset_left[p][i]--;
      end else if (reset_len[p][i] != 0) begin
        reset_len[p][i]--;
      end else begin
        reset_left[p][i] = 500 + $urandom_range(8000);
        reset_len[p][i]  = 1 + $urandom_range(3);
      end
      drive[p].rst_n[i] = reset_left[p][i] != 0;

      if (change) begin
        if ($urandom_range(3) == 0) drive[p].cfg[i] = random_cfg();
        drive[p].cap_en[i]     = $urandom_range(7) != 0;
        drive[p].alloc_pend[i] = random_alloc();
        drive[p].alloc_xfer[i] = $urandom_range(5) != 0;
        drive[p].p10[i]        = random_power(drive[p].alloc_pend[i]);
        drive[p].p100[i]       = random_power(drive[p].alloc_pend[i]);
        drive[p].reason[i]     = ($urandom_range(7) == 0) ? RSN_CAP : RSN_POLICY;
      end
    end
    drive[p].outer_w = random_outer(span);
    drive[p].outer_e = random_outer(span);
  endtask

  // REACHED CASES
  int unsigned leases[N_PAIR][2];
  int unsigned lost_leases[N_PAIR];
  int unsigned excess[N_PAIR];
  int unsigned low_alloc[N_PAIR];

  always @(posedge clk) begin
    if (u_direct.u_pair_chk.cv_lease[0]) leases[0][0]++;
    if (u_direct.u_pair_chk.cv_lease[1]) leases[0][1]++;
    if (u_long.u_pair_chk.cv_lease[0]) leases[1][0]++;
    if (u_long.u_pair_chk.cv_lease[1]) leases[1][1]++;
    if (u_direct.u_pair_chk.cv_lost_lease != '0) lost_leases[0]++;
    if (u_long.u_pair_chk.cv_lost_lease != '0) lost_leases[1]++;
    if (u_direct.u_pair_chk.cv_excess) excess[0]++;
    if (u_long.u_pair_chk.cv_excess) excess[1]++;
    for (int p = 0; p < N_PAIR; p++) begin
      for (int i = 0; i < N_INST; i++) begin
        if (32'(lease[p][i].g_out[SIDE_W]) + 32'(lease[p][i].g_out[SIDE_E]) > 32'(alloc[p][i]))
          low_alloc[p]++;
      end
    end
  end

  // RUN
  int unsigned total_cycles;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    span      = 0;
    gap       = GAP_MIN;
    idle_left = 0;
    gsync     = 1'b0;
    xchg      = 1'b0;
    bnd       = 1'b0;
    bnd_cap   = 1'b0;
    restart   = 1'b0;
    for (int p = 0; p < N_PAIR; p++) begin
      drive[p]        = '0;
      unit_xchg[p]    = '0;
      unit_bnd[p]     = '0;
      unit_bnd_cap[p] = '0;
      unit_restart[p] = '0;
      own_xchg[p]     = 0;
      realign[p]      = 0;
      for (int i = 0; i < N_INST; i++) begin
        reset_left[p][i] = 0;
        reset_len[p][i]  = 2;
        drive[p].cfg[i]  = random_cfg();
        follow[p][i]     = 1'b0;
        own_span[p][i]   = 0;
        own_gap[p][i]    = GAP_MIN;
        own_idle[p][i]   = 0;
      end
    end

    // Both pairs leave reset, then a sync aligns everyone
    for (int c = 0; c < total_cycles; c++) begin
      @(negedge clk);
      if (c == 8) begin
        gsync   = 1'b1;
        bnd     = 1'b1;
        bnd_cap = 1'b1;
        gap     = 0;
      end else begin
        schedule_step();
      end
      for (int p = 0; p < N_PAIR; p++) begin
        inputs_step(p, $urandom_range(15) == 0);
        unit_schedule_step(p);
      end
    end
    @(negedge clk);

    errors = 0;
    for (int p = 0; p < N_PAIR; p++) begin
      $display(
          "pair %0d: lease cycles A to B %0d, B to A %0d, lost-lender cycles %0d, excess cycles %0d, G_out above A %0d, own-schedule exchanges %0d, realigning syncs %0d",
          p, leases[p][0], leases[p][1], lost_leases[p], excess[p], low_alloc[p], own_xchg[p],
          realign[p]);
      if (leases[p][0] == 0 || leases[p][1] == 0 || lost_leases[p] == 0 || excess[p] == 0 ||
          low_alloc[p] == 0 || own_xchg[p] == 0 || realign[p] == 0) begin
        $error("pair %0d: a case of the bound was never reached", p);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
