// Channel controller smoke bench

module tb_ctrl;

  import cg_pkg::*;

  localparam logic [19:0] LockCfg = 20'h00400;
  localparam logic [19:0] PliThresh = 20'h00404;
  localparam logic [19:0] PullCfg = 20'h00408;
  localparam logic [19:0] OverlayCfg = 20'h0040C;
  localparam logic [19:0] TrackCfg = 20'h00410;
  localparam logic [19:0] ReacqCfg = 20'h00414;
  localparam logic [19:0] ChangeLo = 20'h00420;
  localparam logic [19:0] ChangeHi = 20'h00424;
  localparam logic [19:0] LostLo = 20'h00428;
  localparam logic [19:0] LostHi = 20'h0042C;
  localparam logic [19:0] Pattern0 = 20'h00440;

  localparam logic [7:0] CtrlCfg = 8'h00;
  localparam logic [7:0] CtrlState = 8'h10;
  localparam logic [7:0] LockStatus = 8'h14;
  localparam logic [7:0] Counts = 8'h18;
  localparam logic [7:0] Bump = 8'h1C;
  localparam logic [7:0] OverlayStatus = 8'h20;
  localparam logic [7:0] ReacqStatus = 8'h30;
  localparam logic [7:0] Entries = 8'h34;
  localparam logic [7:0] GoodCarr = 8'h38;

  // 25-bit overlay, first bit in bit 24
  localparam logic [24:0] SecondaryCode = 25'h07015B2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cg_lock_result_t lock;
  logic lock_valid = 1'b0;
  logic lock_ready;
  cg_update_t update;
  logic update_valid;
  logic update_ready = 1'b1;
  cg_reg_req_t reg_req = '0;
  cg_reg_rsp_t reg_rsp;
  cg_lock_cfg_t lock_cfg;
  logic state_change_evt;
  logic lost_evt;

  cg_tlp_result_t estimate_in;
  logic estimate_in_valid = 1'b0;
  logic estimate_in_ready;
  cg_lock_result_t estimate_out;
  logic estimate_out_valid;
  longint estimate_takes[$];
  longint estimate_results[$];

  cg_update_t updates[$];
  int change_events = 0;
  int read_meets_take = 0;
  longint cycle = 0;
  longint take_cycles[$];
  longint update_cycles[$];
  int lost_events = 0;
  int stall_percent = 0;
  int passed = 0;
  int failed = 0;
  int errors = 0;

  cg_chan_ctrl u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lock_i            (lock),
      .lock_valid_i      (lock_valid),
      .lock_ready_o      (lock_ready),
      .update_o          (update),
      .update_valid_o    (update_valid),
      .update_ready_i    (update_ready),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .lock_cfg_o        (lock_cfg),
      .state_change_evt_o(state_change_evt),
      .lost_evt_o        (lost_evt)
  );

  // Lock estimators, for their timing only
  cg_lock_est u_lock_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_i      (estimate_in),
      .result_valid_i(estimate_in_valid),
      .result_ready_o(estimate_in_ready),
      .lock_o        (estimate_out),
      .lock_valid_o  (estimate_out_valid),
      .lock_ready_i  (1'b1),
      .cfg_i         (lock_cfg)
  );

  always #1 clk = ~clk;

  // Stop a bench that hangs
  // A fault that holds the controller's ready low would otherwise leave the
  // bench waiting for ever, so the run ends as a failure after this many cycles.
  localparam int unsigned WatchdogCycles = 20_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL watchdog: no finish within %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Collect updates and events, with random backpressure
  // Handshakes are sampled at the falling edge, where valid and ready hold the values that the
  // next rising edge sees. The ready of the result stream depends on no valid, so the driver
  // samples it the same way.
  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      if (update_valid && update_ready) begin
        update_cycles.push_back(cycle);
        updates.push_back(update);
      end
      if (estimate_out_valid) estimate_results.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.take && reg_req.valid && !reg_rsp.ready) read_meets_take++;
      if (state_change_evt) change_events++;
      if (lost_evt) lost_events++;
    end
    update_ready <= $urandom_range(99) >= stall_percent;
  end

  function automatic logic [19:0] channel_base(int channel);
    return 20'h40000 + 20'(channel / 10) * 20'h1000 + 20'(channel % 10) * 20'h100;
  endfunction

  task automatic check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      $display("  FAIL %s: seen 0x%0h, expected 0x%0h", what, seen, expected);
      errors++;
    end
  endtask

  task automatic reg_access(logic write, logic [19:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req <= '0;
  endtask

  task automatic reg_write(logic [19:0] addr, logic [31:0] wdata, logic expect_error = 1'b0);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check($sformatf("write 0x%05h error", addr), 64'(error), 64'(expect_error));
  endtask

  task automatic reg_expect(logic [19:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b0, addr, '0, rdata, error);
    check($sformatf("read 0x%05h error", addr), 64'(error), 64'(0));
    check($sformatf("read 0x%05h", addr), 64'(rdata), 64'(expected));
  endtask

  // Build a result with neutral fields
  function automatic logic [35:0] lock_settings();
    return {lock_cfg.cn0_ms, lock_cfg.pli_shift, lock_cfg.pli_thresh, lock_cfg.cn0_thresh};
  endfunction

  function automatic cg_lock_result_t result(int channel, int index, logic [3:0] state,
                                             logic [1:0] lock_flags);
    cg_lock_result_t r;
    r = '0;
    r.tlp.channel = ChannelWidth'(channel);
    r.tlp.sample = 64'(1000 + 40920 * index);
    r.tlp.cmd_seq = 4'd3;
    r.tlp.closed_loop = 1'b1;
    r.tlp.carr_freq = 32'sd52500 + 32'(index);
    r.tlp.code_freq = 32'h1000_0000 + 32'(index);
    r.tlp.carr_step = 32'sd77;
    r.tlp.dump_ms = 5'd1;
    r.tlp.prompt_i = 16'sd3000;
    r.tlp.info.state = state;
    r.tlp.info.code_ms = 4'd4;
    r.tlp.info.overlay_len = 12'd25;
    r.tlp.info.off_ve = -8'sd24;
    r.tlp.info.off_vl = 8'sd24;
    r.tlp.info.p_i = 16'sd3000;
    r.tlp.info.ve_i = 16'sd1000;
    r.tlp.info.vl_i = 16'sd1000;
    r.lock = lock_flags;
    r.cn0 = 8'd41;
    r.pli = 16'sd30000;
    return r;
  endfunction

  task automatic send(cg_lock_result_t r);
    logic taken;
    @(negedge clk);
    lock <= r;
    lock_valid <= 1'b1;
    do begin
      #0 taken = lock_ready;
      if (taken) take_cycles.push_back(cycle);
      @(negedge clk);
    end while (!taken);
    lock_valid <= 1'b0;
    lock <= cg_lock_result_t'($urandom);
  endtask

  // Send a result and take its update, or check that none comes
  task automatic step(cg_lock_result_t r, output cg_update_t u, input logic expect_update = 1'b1);
    int waited;
    send(r);
    waited = 0;
    while (updates.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!expect_update) begin
      check("update count", 64'(updates.size()), 64'(0));
      u = '0;
      updates = {};
      return;
    end
    if (updates.size() != 1) begin
      $display("  FAIL %0d updates for one result", updates.size());
      errors++;
      u = '0;
      updates = {};
      return;
    end
    u = updates.pop_front();
    check("channel", 64'(u.channel), 64'(r.tlp.channel));
    check("apply", 64'(u.apply), 64'(r.tlp.sample[31:0] + 32'd512));
    check("cmd_seq", 64'(u.cmd_seq), 64'(r.tlp.cmd_seq));
    check("lock", 64'(u.lock), 64'(r.lock));
    check("cn0", 64'(u.cn0), 64'(r.cn0));
  endtask

  task automatic expect_fields(cg_update_t u, logic [3:0] state, logic [4:0] dump_ms, logic wipe,
                               logic [31:0] carr, logic [31:0] code, logic [31:0] carr_step,
                               logic [7:0] code_step, logic [10:0] overlay_step);
    check("state", 64'(u.state), 64'(state));
    check("dump_ms", 64'(u.dump_ms), 64'(dump_ms));
    check("overlay_wipe", 64'(u.overlay_wipe), 64'(wipe));
    check("carr_freq", 64'($unsigned(u.carr_freq)), 64'(carr));
    check("code_freq", 64'(u.code_freq), 64'(code));
    check("carr_step", 64'($unsigned(u.carr_step)), 64'(carr_step));
    check("code_step", 64'($unsigned(u.code_step)), 64'(code_step));
    check("overlay_step", 64'(u.overlay_step), 64'(overlay_step));
  endtask

  task automatic finish_test(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  // Reset values, refused writes and the decode
  task automatic test_registers();
    logic [31:0] rdata;
    logic error;
    $display("registers: reset values and refused writes");
    reg_expect(LockCfg, 32'h001E_0414);
    reg_expect(PliThresh, 32'h0000_4000);
    reg_expect(PullCfg, 32'h07D0_0032);
    reg_expect(OverlayCfg, 32'h0000_0208);
    reg_expect(TrackCfg, 32'h0000_0828);
    reg_expect(ReacqCfg, 32'h0000_3204);
    reg_expect(channel_base(39) + 20'(CtrlCfg), 32'h0000_0004);
    check("lock_cfg_o", 64'(lock_settings()), 64'({8'd20, 4'd4, 16'h4000, 8'd30}));
    check("cn0_offset reset", 64'(lock_cfg.cn0_offset[39]), 64'(0));
    reg_write(LockCfg, 32'h0000_0300, 1'b1);
    reg_write(ReacqCfg, 32'h0000_0009, 1'b1);
    reg_write(channel_base(3) + 20'(CtrlCfg), 32'h0000_0000, 1'b1);
    reg_write(channel_base(3) + 20'(CtrlCfg), 32'h0000_0015, 1'b1);
    reg_expect(channel_base(3) + 20'(CtrlCfg), 32'h0000_0004);
    reg_write(channel_base(3) + 20'(CtrlCfg), 32'hFF6E_0114);
    reg_expect(channel_base(3) + 20'(CtrlCfg), 32'h006E_0114);
    check("cn0_offset of channel 3", 64'(lock_cfg.cn0_offset[3]), 64'(8'h6E));
    check("cn0_offset of channel 4", 64'(lock_cfg.cn0_offset[4]), 64'(0));
    reg_write(channel_base(3) + 20'(CtrlCfg), 32'h0000_0114);
    reg_expect(channel_base(3) + 20'(CtrlCfg), 32'h0000_0114);
    reg_write(LockCfg, 32'h0023_0A10);
    check("lock_cfg_o", 64'(lock_settings()), 64'({8'h10, 4'hA, 16'h4000, 8'h23}));
    reg_write(ReacqCfg, 32'h0000_0F04, 1'b1);
    reg_write(LockCfg, 32'h0023_0A33, 1'b1);
    reg_write(ReacqCfg, 32'h0000_1004);
    reg_write(LockCfg, 32'h0023_0A10);
    reg_expect(ReacqCfg, 32'h0000_1004);
    reg_write(ReacqCfg, 32'h0000_3204);
    reg_expect(LockCfg, 32'h0023_0A10);
    reg_access(1'b0, 20'h40A00, '0, rdata, error);
    check("slot 10 error", 64'(error), 64'(1));
    reg_access(1'b0, 20'h00418, '0, rdata, error);
    check("undefined offset error", 64'(error), 64'(1));
    reg_access(1'b0, 20'h00402, '0, rdata, error);
    check("unaligned error", 64'(error), 64'(1));
    finish_test("registers");
  endtask

  // Pull-in qualifies, then waits for the code epoch
  task automatic test_pull_in();
    cg_update_t u;
    cg_lock_result_t r;
    logic [1:0] flags[8] = '{2'd3, 2'd1, 2'd3, 2'd3, 2'd3, 2'd3, 2'd3, 2'd3};
    $display("pull_in: qualification, lock drop and alignment to the code epoch");
    reg_write(PullCfg, 32'h0064_0006);
    for (int index = 0; index < 8; index++) begin
      r = result(5, index, CH_PULL_IN, flags[index]);
      r.tlp.restart = index == 0;
      r.tlp.info.ms_in_code = 4'(index % 4);
      step(r, u);
      if (index < 7) begin
        expect_fields(u, CH_PULL_IN, 5'd1, 1'b0, r.tlp.carr_freq, r.tlp.code_freq, 32'd77, 8'd0,
                      11'd0);
      end else begin
        expect_fields(u, CH_OVERLAY, 5'd4, 1'b0, r.tlp.carr_freq, r.tlp.code_freq, 32'd77, 8'd0,
                      11'd0);
      end
    end
    reg_expect(channel_base(5) + 20'(Counts), 32'h0000_0008);
    reg_expect(channel_base(5) + 20'(CtrlState), 32'd3);
    reg_expect(ChangeLo, 32'h0000_0020);
    check("state change events", 64'(change_events), 64'(1));
    reg_write(ChangeLo, 32'hFFFF_FFFF);
    reg_expect(ChangeLo, 32'h0);
    r = result(5, 8, CH_PULL_IN, 2'd0);
    r.tlp.restart = 1'b1;
    step(r, u);
    reg_expect(channel_base(5) + 20'(Counts), 32'h0000_0001);
    finish_test("pull_in");
  endtask

  // Overlay search finds rotation 7 inverted
  task automatic test_overlay_search();
    cg_update_t u;
    cg_lock_result_t r;
    int slot_index;
    $display("overlay_search: 25-bit overlay, index off by 7, half-cycle inversion");
    reg_write(channel_base(12) + 20'(CtrlCfg), 32'h0000_0114);
    r = result(12, 0, CH_OVERLAY, 2'd3);
    r.tlp.restart = 1'b1;
    r.tlp.dump_ms = 5'd1;
    step(r, u);
    expect_fields(u, CH_OVERLAY, 5'd4, 1'b0, r.tlp.carr_freq, r.tlp.code_freq, 32'd77, 8'd0, 11'd0);
    for (int k = 0; k < 25; k++) begin
      r = result(12, 1 + k, CH_OVERLAY, 2'd3);
      r.tlp.dump_ms = 5'd4;
      slot_index = (3 + k) % 25;
      r.tlp.info.overlay_bit = SecondaryCode[24-slot_index];
      r.tlp.prompt_i = (SecondaryCode[24-(slot_index+7)%25] ^ 1'b1) ? -16'sd2500 : 16'sd2500;
      step(r, u);
      if (k < 24) begin
        check("state during collection", 64'(u.state), 64'(CH_OVERLAY));
      end else begin
        expect_fields(u, CH_LOCK, 5'd20, 1'b1, r.tlp.carr_freq, r.tlp.code_freq, 32'h8000_004D,
                      8'd0, 11'd7);
      end
    end
    reg_expect(channel_base(12) + 20'(OverlayStatus), 32'h0019_0067);
    reg_expect(channel_base(12) + 20'(Entries), 32'h0000_0001);
    finish_test("overlay_search");
  endtask

  // Ties between rotations and polarities go to in phase, then the lower rotation
  task automatic test_overlay_ties();
    cg_update_t u;
    cg_lock_result_t r;
    $display("overlay_ties: a 4-bit overlay that matches at four candidates");
    reg_write(channel_base(13) + 20'(CtrlCfg), 32'h0000_0104);
    for (int k = 0; k < 4; k++) begin
      r = result(13, k, CH_OVERLAY, 2'd3);
      r.tlp.restart = k == 0;
      r.tlp.dump_ms = 5'd4;
      r.tlp.info.overlay_len = 12'd4;
      r.tlp.info.overlay_bit = k[0];
      r.tlp.prompt_i = k[0] ? -16'sd700 : 16'sd700;
      step(r, u);
    end
    expect_fields(u, CH_LOCK, 5'd4, 1'b1, r.tlp.carr_freq, r.tlp.code_freq, 32'd77, 8'd0, 11'd0);
    reg_expect(channel_base(13) + 20'(OverlayStatus), 32'h0004_0040);
    finish_test("overlay_ties");
  endtask

  // Confirmation of a known index fails on too many errors
  task automatic test_overlay_confirm();
    cg_update_t u;
    cg_lock_result_t r;
    $display("overlay_confirm: in-phase confirmation, then a failure back to pull-in");
    reg_write(OverlayCfg, 32'h0000_0104);
    for (int k = 0; k < 4; k++) begin
      r = result(20, k, CH_OVERLAY, 2'd3);
      r.tlp.restart = k == 0;
      r.tlp.dump_ms = 5'd4;
      r.tlp.info.overlay_len = 12'd1800;
      r.tlp.info.overlay_bit = k[0];
      r.tlp.prompt_i = (k[0] ^ (k == 2)) ? -16'sd900 : 16'sd900;
      step(r, u);
    end
    check("confirmed state", 64'(u.state), 64'(CH_LOCK));
    check("confirmed step", 64'(u.overlay_step), 64'(0));
    check("confirmed carrier step", 64'($unsigned(u.carr_step)), 64'(77));
    reg_expect(channel_base(20) + 20'(OverlayStatus), 32'h0004_0140);
    for (int k = 0; k < 4; k++) begin
      r = result(21, k, CH_OVERLAY, 2'd3);
      r.tlp.restart = k == 0;
      r.tlp.dump_ms = 5'd4;
      r.tlp.info.overlay_bit = 1'b0;
      r.tlp.prompt_i = k < 2 ? -16'sd900 : 16'sd900;
      step(r, u);
    end
    check("failed state", 64'(u.state), 64'(CH_PULL_IN));
    check("failed dump period", 64'(u.dump_ms), 64'(1));
    reg_expect(channel_base(21) + 20'(OverlayStatus), 32'h0004_0280);
    reg_expect(channel_base(21) + 20'(Entries), 32'h0001_0000);
    reg_expect(channel_base(21) + 20'(Counts), 32'h0000_0004);
    reg_write(OverlayCfg, 32'h0000_0208);
    finish_test("overlay_confirm");
  endtask

  // Bump-jump steps toward the very early tap, then loss of lock
  task automatic test_bump_jump();
    cg_update_t u;
    cg_lock_result_t r;
    logic [2:0] winner[6] = '{3'd1, 3'd1, 3'd0, 3'd1, 3'd1, 3'd2};
    $display("bump_jump: very early wins three times net, then the lock is lost");
    reg_write(TrackCfg, 32'h0000_0302);
    reg_write(channel_base(33) + 20'(CtrlCfg), 32'h0000_0004);
    for (int index = 0; index < 6; index++) begin
      r = result(33, index, CH_LOCK, 2'd3);
      r.tlp.restart = index == 0;
      r.tlp.dump_ms = 5'd4;
      if (winner[index] == 3'd1) r.tlp.info.ve_i = 16'sd3001;
      if (winner[index] == 3'd2) r.tlp.info.vl_q = -16'sd3001;
      step(r, u);
      check("lock state", 64'(u.state), 64'(CH_LOCK));
      check("lock wipe", 64'(u.overlay_wipe), 64'(1));
      check("code step", 64'($unsigned(u.code_step)), index == 4 ? 64'(8'hE8) : 64'(0));
    end
    reg_expect(channel_base(33) + 20'(Bump), 32'h0001_0100);
    r = result(33, 6, CH_LOCK, 2'd1);
    step(r, u);
    check("first unlocked dump", 64'(u.state), 64'(CH_LOCK));
    r = result(33, 7, CH_LOCK, 2'd2);
    step(r, u);
    check("second unlocked dump", 64'(u.state), 64'(CH_REACQ));
    reg_write(TrackCfg, 32'h0000_0828);
    finish_test("bump_jump");
  endtask

  // Bump-jump steps toward the very late tap
  task automatic test_bump_jump_late();
    cg_update_t u;
    cg_lock_result_t r;
    logic [2:0] winner[6] = '{3'd2, 3'd2, 3'd0, 3'd2, 3'd2, 3'd1};
    $display("bump_jump_late: very late wins three times net");
    reg_write(TrackCfg, 32'h0000_0302);
    reg_write(channel_base(34) + 20'(CtrlCfg), 32'h0000_0004);
    for (int index = 0; index < 6; index++) begin
      r = result(34, index, CH_LOCK, 2'd3);
      r.tlp.restart = index == 0;
      r.tlp.dump_ms = 5'd4;
      if (winner[index] == 3'd1) r.tlp.info.ve_i = 16'sd3001;
      if (winner[index] == 3'd2) r.tlp.info.vl_q = -16'sd3001;
      step(r, u);
      check("lock state", 64'(u.state), 64'(CH_LOCK));
      check("code step", 64'($unsigned(u.code_step)), index == 4 ? 64'(8'h18) : 64'(0));
    end
    reg_expect(channel_base(34) + 20'(Bump), 32'h0100_0001);
    reg_write(TrackCfg, 32'h0000_0828);
    finish_test("bump_jump_late");
  endtask

  // Loss time counts the dump periods of unlocked dumps and restarts on a locked one
  task automatic test_loss_time();
    cg_update_t u;
    cg_lock_result_t r;
    logic [1:0] flags[6] = '{2'd3, 2'd1, 2'd3, 2'd2, 2'd0, 2'd0};
    logic [3:0] states[6] = '{CH_LOCK, CH_LOCK, CH_LOCK, CH_LOCK, CH_LOCK, CH_REACQ};
    $display("loss_time: LOSS_MS 8 on 4 ms dumps");
    reg_write(TrackCfg, 32'h0000_0008);
    for (int index = 0; index < 5; index++) begin
      r = result(35, index, CH_LOCK, flags[index]);
      r.tlp.restart = index == 0;
      r.tlp.dump_ms = 5'd4;
      step(r, u);
      check("state after the dump", 64'(u.state), 64'(states[index+1]));
    end
    reg_expect(ChangeHi, 32'h0000_000A);
    reg_write(ChangeHi, 32'h0000_0008);
    reg_write(TrackCfg, 32'h0000_0828);
    finish_test("loss_time");
  endtask

  // Pull-in times out, the pattern runs out and the channel is lost
  task automatic test_reacquisition();
    cg_update_t u;
    cg_lock_result_t r;
    logic [31:0] good_carr;
    logic [31:0] good_code;
    $display("reacquisition: time-out, two pattern entries, lost");
    reg_write(PullCfg, 32'h0003_0032);
    reg_write(ReacqCfg, 32'h0000_0202, 1'b1);
    reg_write(LockCfg, 32'h0023_0A02);
    reg_write(ReacqCfg, 32'h0000_0202);
    reg_write(Pattern0, {24'sd1000, 8'sd16});
    reg_write(Pattern0 + 20'h4, {-24'sd2000, -8'sd32});
    r = result(36, 0, CH_PULL_IN, 2'd0);
    r.tlp.restart = 1'b1;
    good_carr = r.tlp.carr_freq;
    good_code = r.tlp.code_freq;
    step(r, u);
    step(result(36, 1, CH_PULL_IN, 2'd0), u);
    step(result(36, 2, CH_PULL_IN, 2'd1), u);
    expect_fields(u, CH_REACQ, 5'd1, 1'b0, good_carr + 32'd1000, good_code, 32'd0, 8'd16, 11'd0);
    step(result(36, 3, CH_REACQ, 2'd2), u);
    expect_fields(u, CH_REACQ, 5'd1, 1'b0, good_carr + 32'd1000, good_code, 32'd0, 8'd0, 11'd0);
    step(result(36, 4, CH_REACQ, 2'd0), u);
    expect_fields(u, CH_REACQ, 5'd1, 1'b0, good_carr - 32'd2000, good_code, 32'd0, 8'hE0, 11'd0);
    reg_expect(channel_base(36) + 20'(ReacqStatus), 32'h0000_0002);
    step(result(36, 5, CH_REACQ, 2'd0), u);
    step(result(36, 6, CH_REACQ, 2'd0), u);
    expect_fields(u, CH_LOST, 5'd1, 1'b0, good_carr, good_code, 32'd0, 8'd0, 11'd0);
    step(result(36, 7, CH_LOST, 2'd0), u, 1'b0);
    reg_expect(LostHi, 32'h0000_0010);
    reg_expect(ChangeHi, 32'h0000_0012);
    check("lost events", 64'(lost_events), 64'(1));
    reg_write(LostHi, 32'h0000_0010);
    reg_expect(LostHi, 32'h0);
    r = result(37, 0, CH_REACQ, 2'd2);
    r.cn0_valid = 1'b1;
    step(r, u);
    expect_fields(u, CH_PULL_IN, 5'd1, 1'b0, r.tlp.carr_freq, r.tlp.code_freq, 32'd77, 8'd0, 11'd0);
    reg_expect(channel_base(37) + 20'(Entries), 32'h0100_0000);
    reg_write(PullCfg, 32'h07D0_0032);
    reg_write(ReacqCfg, 32'h0000_3204);
    reg_write(LockCfg, 32'h0023_0A10);
    finish_test("reacquisition");
  endtask

  // Lock stages the code period when TRACK_MS is not a multiple of it
  task automatic test_track_period();
    cg_update_t u;
    cg_lock_result_t r;
    logic [4:0] track[4] = '{5'd6, 5'd8, 5'd20, 5'd8};
    logic [3:0] code[4] = '{4'd4, 4'd4, 4'd10, 4'd10};
    logic [4:0] staged[4] = '{5'd4, 5'd8, 5'd20, 5'd10};
    $display("track_period: TRACK_MS against the code period on entry to lock");
    for (int k = 0; k < 4; k++) begin
      reg_write(channel_base(22) + 20'(CtrlCfg), 32'(track[k]));
      r = result(22, k, CH_LOCK, 2'd3);
      r.tlp.restart = 1'b1;
      r.tlp.info.code_ms = code[k];
      step(r, u);
      check($sformatf("state, TRACK_MS %0d, code_ms %0d", track[k], code[k]), 64'(u.state),
            64'(CH_LOCK));
      check($sformatf("dump period, TRACK_MS %0d, code_ms %0d", track[k], code[k]), 64'(u.dump_ms),
            64'(staged[k]));
    end
    reg_write(channel_base(22) + 20'(CtrlCfg), 32'h0000_0004);
    finish_test("track_period");
  endtask

  // Open-loop, idle and lost results give no update
  task automatic test_no_update();
    cg_update_t u;
    cg_lock_result_t r;
    $display("no_update: closed loop 0, idle and waiting");
    r = result(7, 0, CH_PULL_IN, 2'd3);
    r.tlp.closed_loop = 1'b0;
    r.tlp.restart = 1'b1;
    r.cn0 = 8'd37;
    r.pli = -16'sd5;
    step(r, u, 1'b0);
    reg_expect(channel_base(7) + 20'(LockStatus), 32'hFFFB_2503);
    reg_expect(channel_base(7) + 20'(CtrlState), 32'd0);
    step(result(8, 0, CH_IDLE, 2'd3), u, 1'b0);
    step(result(9, 0, CH_WAIT, 2'd3), u, 1'b0);
    finish_test("no_update");
  endtask

  // Register reads that meet results on the shared read port
  task automatic test_reads_in_traffic();
    cg_update_t u;
    $display("reads_in_traffic: register reads while results stream in");
    fork
      begin
        for (int index = 0; index < 12; index++) begin
          step(result(15, index, CH_LOCK, 2'd3), u);
          check("traffic state", 64'(u.state), 64'(CH_LOCK));
        end
      end
      begin
        for (int index = 0; index < 40; index++) begin
          reg_expect(channel_base(16) + 20'(CtrlCfg), 32'h0000_0004);
          reg_expect(PliThresh, 32'h0000_4000);
        end
      end
    join
    reg_expect(channel_base(15) + 20'(CtrlState), 32'd4);
    $display("  %0d register requests met a take", read_meets_take);
    if (read_meets_take == 0) begin
      $display("  FAIL no register request met a take");
      errors++;
    end
    finish_test("reads_in_traffic");
  endtask

  // Measure the latency and the interval of a stream without backpressure
  task automatic test_pass_timing();
    longint latency;
    longint interval;
    longint worst_latency;
    longint worst_interval;
    $display("pass_timing: 16 results back to back, no backpressure");
    stall_percent = 0;
    repeat (4) @(posedge clk);
    take_cycles   = {};
    update_cycles = {};
    for (int index = 0; index < 16; index++) begin
      send(result(index, index, CH_LOCK, 2'd3));
    end
    repeat (20) @(posedge clk);
    $display("  %0d takes, %0d updates", take_cycles.size(), update_cycles.size());
    check("updates", 64'(update_cycles.size()), 64'(16));
    worst_latency  = 0;
    worst_interval = 0;
    for (int index = 0; index < take_cycles.size() && index < update_cycles.size(); index++) begin
      latency = update_cycles[index] - take_cycles[index];
      if (latency > worst_latency) worst_latency = latency;
      if (index > 0) begin
        interval = take_cycles[index] - take_cycles[index-1];
        if (interval > worst_interval) worst_interval = interval;
      end
    end
    $display("  worst latency %0d cycles, worst interval %0d cycles", worst_latency,
             worst_interval);
    if (worst_latency > 128 || worst_interval > 64) begin
      $display("  FAIL latency or interval past the budget");
      errors++;
    end
    updates = {};
    stall_percent = 40;
    finish_test("pass_timing");
  endtask

  // Measure the lock estimators with 16 results offered back to back
  task automatic test_estimator_timing();
    longint latency;
    longint interval;
    longint worst_latency;
    longint worst_interval;
    cg_tlp_result_t r;
    logic taken;
    int pairs;
    $display("estimator_timing: 16 results offered back to back, no backpressure");
    estimate_takes   = {};
    estimate_results = {};
    for (int index = 0; index < 16; index++) begin
      r = '0;
      r.channel = ChannelWidth'(index % 3);
      r.restart = index < 3;
      r.dump_ms = 5'd1;
      r.exponent = 4'($urandom_range(10));
      r.prompt_i = 16'($urandom);
      r.prompt_q = 16'($urandom);
      @(negedge clk);
      estimate_in <= r;
      estimate_in_valid <= 1'b1;
      do begin
        #0 taken = estimate_in_ready;
        if (taken) estimate_takes.push_back(cycle);
        @(negedge clk);
      end while (!taken);
      estimate_in_valid <= 1'b0;
    end
    repeat (60) @(posedge clk);
    $display("  %0d takes, %0d results", estimate_takes.size(), estimate_results.size());
    check("estimator results", 64'(estimate_results.size()), 64'(16));
    worst_latency = 0;
    worst_interval = 0;
    pairs = estimate_takes.size() < estimate_results.size() ? estimate_takes.size() :
        estimate_results.size();
    for (int index = 0; index < pairs; index++) begin
      latency = estimate_results[index] - estimate_takes[index];
      if (latency > worst_latency) worst_latency = latency;
      if (index > 0) begin
        interval = estimate_takes[index] - estimate_takes[index-1];
        if (interval > worst_interval) worst_interval = interval;
      end
    end
    $display("  worst latency %0d cycles, worst interval %0d cycles", worst_latency,
             worst_interval);
    if (worst_latency > 128 || worst_interval > 64) begin
      $display("  FAIL latency or interval past the budget");
      errors++;
    end
    finish_test("estimator_timing");
  endtask

  // Reset in the middle of a pass, then an access in the first cycle
  task automatic test_reset();
    cg_lock_result_t r;
    $display("reset: core reset during a pass and a register read in its first cycle");
    reg_write(LockCfg, 32'h0023_0A10);
    r = result(2, 0, CH_PULL_IN, 2'd3);
    r.tlp.restart = 1'b1;
    send(r);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check("ready in reset", 64'(lock_ready), 64'(0));
      check("update valid in reset", 64'(update_valid), 64'(0));
    end
    rst_n   <= 1'b1;
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: LockCfg, wdata: '0};
    do @(posedge clk); while (!reg_rsp.ready);
    check("first read error", 64'(reg_rsp.error), 64'(0));
    check("first read", 64'(reg_rsp.rdata), 64'h001E_0414);
    reg_req <= '0;
    repeat (20) @(posedge clk);
    check("updates after reset", 64'(updates.size()), 64'(0));
    updates = {};
    reg_expect(channel_base(2) + 20'(LockStatus), 32'h0);
    finish_test("reset");
  endtask

  initial begin
    lock = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    test_registers();
    stall_percent = 40;
    test_pull_in();
    test_overlay_search();
    test_overlay_ties();
    test_overlay_confirm();
    test_bump_jump();
    test_bump_jump_late();
    test_loss_time();
    test_reacquisition();
    test_track_period();
    test_no_update();
    test_reads_in_traffic();
    test_pass_timing();
    test_estimator_timing();
    test_reset();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
