  // PATCH_CTRL.ARM WITH OTHER BITS WHILE THE PATCH PORT IS LOCKED

  localparam logic [31:0] PATCH_ALL_BITS = ALB_PATCH_ARM | ALB_PATCH_REVERT | ALB_PATCH_CANCEL |
      ALB_PATCH_ADDR_RST;
  localparam logic [11:0] PATCH_ADDR_MARK = 12'd5;
  localparam int PATCH_IDLE = 0;
  localparam int PATCH_CHECKING = 1;
  localparam int PATCH_SWITCH_PENDING = 2;

  task automatic patch_ctrl_write(input logic [31:0] bits, output logic err);
    logic [31:0] rdata;
    apb_xfer(1'b1, ALB_PATCH_CTRL, bits, 4'hF, rdata, err);
  endtask

  // A write holding ARM while the port is locked is refused whole, so the other bits of it must
  // not act either
  task automatic patch_refused(input logic [31:0] bits, input int state, input int addr);
    logic [31:0] data;
    logic err;
    patch_ctrl_write(bits, err);
    require(err === 1'b1, $sformatf("PATCH_CTRL 0x%0h while locked gave no PSLVERR", bits));
    apb_read(ALB_PATCH_STATUS, data);
    require(data[1:0] == 2'(state), $sformatf(
            "PATCH_STATUS state %0d after refused PATCH_CTRL 0x%0h, expected %0d", data[1:0],
            bits, state));
    apb_read(ALB_PATCH_ADDR, data);
    require(data[7:0] == 8'(addr), $sformatf(
            "PATCH_ADDR %0d after refused PATCH_CTRL 0x%0h, expected %0d", data[7:0], bits, addr));
  endtask

  task automatic wait_patch_state(input int state, input int limit, output logic [31:0] data);
    int waited = 0;
    do begin
      apb_read(ALB_PATCH_STATUS, data);
      wait_cycles(20);
      waited += 20;
    end while (data[1:0] != 2'(state) && waited < limit);
    require(data[1:0] == 2'(state), $sformatf(
            "PATCH_STATUS state %0d, expected %0d within %0d cycles", data[1:0], state, limit));
  endtask

  task automatic test_patch_arm_locked();
    logic [31:0] data;
    logic err;
    longint armed_at;
    start_common(4);
    traffic = 1'b1;
    activity_max = 8;

    phase = "load bank 0";
    load_patch(0, 0, 1'b0);
    apb_write(ALB_PATCH_ADDR, 32'(PATCH_ADDR_MARK));

    // Arm early in the period so that the check and the refused writes end well before the
    // boundary that switches
    phase = "checking";
    wait_offset(300);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
    armed_at = alb_model_cycle();
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_CANCEL, PATCH_CHECKING, PATCH_ADDR_MARK);
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_REVERT, PATCH_CHECKING, PATCH_ADDR_MARK);
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_ADDR_RST, PATCH_CHECKING, PATCH_ADDR_MARK);
    patch_refused(PATCH_ALL_BITS, PATCH_CHECKING, PATCH_ADDR_MARK);
    require(alb_model_cycle() < armed_at + 250, "refused writes did not fit inside the check");

    phase = "switch pending";
    wait_patch_state(PATCH_SWITCH_PENDING, 400, data);
    require(data[5] == 1'b1, "check of a good table did not pass");
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_CANCEL, PATCH_SWITCH_PENDING, PATCH_ADDR_MARK);
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_REVERT | ALB_PATCH_ADDR_RST, PATCH_SWITCH_PENDING,
                  PATCH_ADDR_MARK);
    patch_refused(PATCH_ALL_BITS, PATCH_SWITCH_PENDING, PATCH_ADDR_MARK);

    // ADDR_RST alone is accepted while locked
    patch_ctrl_write(ALB_PATCH_ADDR_RST, err);
    require(err === 1'b0, "ADDR_RST alone while locked gave PSLVERR");
    apb_read(ALB_PATCH_ADDR, data);
    require(data[7:0] == 8'd0, $sformatf("PATCH_ADDR %0d after ADDR_RST while locked", data[7:0]));

    phase = "switched";
    wait_patch_state(PATCH_IDLE, 5000, data);
    require(data[2] == 1'b1 && data[3] == 1'b0, $sformatf(
            "PATCH_STATUS 0x%0h after the switch, expected bank 0 active", data));

    // Unlocked, the same bits act in the order CANCEL, REVERT, ARM
    phase = "unlocked ARM with CANCEL";
    load_patch(0, 0, 1'b0);
    patch_ctrl_write(ALB_PATCH_ARM | ALB_PATCH_CANCEL, err);
    require(err === 1'b0, "ARM with CANCEL while unlocked gave PSLVERR");
    apb_read(ALB_PATCH_STATUS, data);
    require(data[1:0] == 2'(PATCH_CHECKING), $sformatf(
            "PATCH_STATUS state %0d after ARM with CANCEL while unlocked", data[1:0]));
    wait_patch_state(PATCH_SWITCH_PENDING, 400, data);
    patch_refused(ALB_PATCH_ARM | ALB_PATCH_CANCEL, PATCH_SWITCH_PENDING, 0);
    phase = "cancel";
    patch_ctrl_write(ALB_PATCH_CANCEL, err);
    require(err === 1'b0, "CANCEL while switch pending gave PSLVERR");
    wait_patch_state(PATCH_IDLE, 200, data);
    wait_cycles(5000);
  endtask
