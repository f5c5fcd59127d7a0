// Dump, loop update and host command of one sample

module cg_engine_steps #(
    parameter type update_t = cg_pkg::cg_update_t,
    localparam int StepWidth = 10,
    localparam int MoveWidth = 4,
    localparam int CodeLenWidth = cg_engine_pkg::CodeLenWidth
) (
    input  cg_engine_pkg::cg_nco_t                                  nco_i,
    input  cg_engine_pkg::cg_ctrl_t                                 ctrl_i,
    input  cg_pkg::cg_settings_t                                    active_set_i,
    input  cg_pkg::cg_settings_t                                    shadow_set_i,
    input  logic                                                    committed_i,
    input  logic                                                    copy_i,
    input  cg_engine_pkg::cg_cmd_t                                  cmd_i,
    input  logic                                                    exec_i,
    input  logic                                                    arm_i,
    // The channel and apply fields were used when the update was taken.
    // verilator lint_off UNUSEDSIGNAL
    input  update_t                                                 update_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                    take_i,
    output cg_engine_pkg::cg_ctrl_t                                 ctrl_o,
    output cg_pkg::cg_settings_t                                    set_o,
    output logic                                                    copy_o,
    output logic                                                    handoff_o,
    output logic                                                    discard_o,
    output logic                                                    step_dump_o,
    output logic                    [                         31:0] record_period_o,
    output logic                    [    cg_pkg::MsInCodeWidth-1:0] record_ms_in_code_o,
    output logic                    [cg_pkg::OverlayIndexWidth-1:0] record_overlay_o,
    output cg_engine_pkg::cg_nco_t                                  nco_o,
    output logic signed             [                MoveWidth-1:0] move_o,
    output logic signed             [                         32:0] carr_step_o,
    output logic                    [             CodeLenWidth-1:0] code_len_o,
    output logic                    [    cg_pkg::MsInCodeWidth-1:0] code_ms_o,
    output logic                    [                         31:0] period_up_o,
    output logic                    [                         31:0] period_down_o,
    output logic                    [cg_pkg::OverlayIndexWidth-1:0] overlay_up_o,
    output logic                    [cg_pkg::OverlayIndexWidth-1:0] overlay_down_o,
    output logic                                                    overlay_step_o,
    output logic                    [             CodeLenWidth-1:0] handoff_chip_o,
    output logic                    [       cg_pkg::Mod33Width-1:0] handoff_mod33_o
);

  import cg_pkg::*;

  localparam int ChipsPerMsShift = 10;
  localparam int OverlaySumWidth = OverlayLenWidth + 1;
  localparam int HighWidth = 5;
  localparam int LowWidth = 5;
  localparam int Mod33SumWidth = Mod33Width + 1;
  localparam int MsSumWidth = ChipInMsWidth + 2;
  localparam logic [DumpMsWidth-1:0] MsCountMax = '1;

  logic                                            dump;
  logic                                            update_apply;
  logic                                            nco_cmd;
  logic                                            stop_cmd;
  cg_pkg::cg_settings_t                            wrap_set;
  cg_engine_pkg::cg_ctrl_t                         ctrl;
  logic                                            running;
  logic signed             [        MoveWidth-1:0] move;
  logic signed             [       MsSumWidth-1:0] ms_chip_sum;
  logic                                            cross_forward;
  logic                                            cross_back;
  logic                                            counted;
  logic                                            step_epoch;
  logic                    [      DumpMsWidth-1:0] ms_count_next;
  logic                                            step_copy;
  logic                    [    MsInCodeWidth-1:0] ms_next;
  logic signed             [     TapOffsetWidth:0] code_step_sum;
  logic signed             [        StepWidth-1:0] step_sum;
  logic signed             [                 32:0] update_carr_step;
  logic signed             [                 32:0] cmd_carr_step;
  logic                    [     CodeLenWidth-1:0] hand_chip;
  logic signed             [    Mod33SumWidth-1:0] hand_mod_diff;
  logic                    [       Mod33Width-1:0] hand_mod33;
  logic                    [        HighWidth-1:0] chip_high;
  logic                    [         LowWidth-1:0] chip_low;
  logic                    [  OverlaySumWidth-1:0] overlay_next;
  logic                    [  OverlaySumWidth-1:0] overlay_sum;
  logic                    [OverlayIndexWidth-1:0] overlay_wrap;
  logic                    [OverlayIndexWidth-1:0] overlay_stepped;
  cg_engine_pkg::cg_nco_t                          nco;

  assign dump = nco_i.dump_due;
  assign handoff_o = exec_i && cmd_i.kind == CMD_HANDOFF;
  assign nco_cmd = exec_i && cmd_i.kind == CMD_NCO;
  assign stop_cmd = exec_i && cmd_i.kind == CMD_STOP;

  // Select the settings of the steps and those after the sample
  // A step dump copies the commit after the steps, so the steps still wrap with the old set.
  assign wrap_set = copy_i ? shadow_set_i : active_set_i;
  assign step_copy = step_dump_o && committed_i;
  assign set_o = step_copy ? shadow_set_i : wrap_set;
  assign copy_o = copy_i || step_copy;
  assign code_ms_o = wrap_set.code_ms;

  // Discard an update computed before the last command
  assign update_apply = take_i && update_i.cmd_seq == ctrl_i.cmd_seq;
  assign discard_o = take_i && !update_apply;

  // Apply the control part of steps 1 to 3
  always_comb begin
    ctrl = ctrl_i;

    // Step 1, dump
    if (dump) begin
      ctrl.restart = 1'b0;
      if (ctrl_i.next_valid) begin
        ctrl.dump_ms      = ctrl_i.next_dump_ms;
        ctrl.overlay_wipe = ctrl_i.next_wipe;
        ctrl.next_valid   = 1'b0;
      end
    end

    // Step 2, loop update
    if (update_apply) begin
      ctrl.carr_freq    = update_i.carr_freq;
      ctrl.code_freq    = update_i.code_freq;
      ctrl.next_dump_ms = update_i.dump_ms;
      ctrl.next_wipe    = update_i.overlay_wipe;
      ctrl.next_valid   = 1'b1;
      ctrl.state        = update_i.state;
      ctrl.lock         = update_i.lock;
      ctrl.cn0          = update_i.cn0;
    end

    // Step 3, host command
    if (exec_i) begin
      ctrl.cmd_seq = ctrl_i.cmd_seq + CmdSeqWidth'(1);
      ctrl.restart = 1'b1;
    end
    if (nco_cmd) begin
      ctrl.carr_freq = cmd_i.param.carr_freq;
      ctrl.code_freq = cmd_i.param.code_freq;
      if (cmd_i.param.stage) begin
        ctrl.next_dump_ms = cmd_i.param.dump_ms;
        ctrl.next_wipe    = cmd_i.param.overlay_wipe;
        ctrl.next_valid   = 1'b1;
      end
    end
    if (stop_cmd) begin
      ctrl.active = 1'b0;
      ctrl.arming = 1'b0;
      ctrl.state  = StateWidth'(CH_IDLE);
      ctrl.lock   = '0;
      ctrl.cn0    = '0;
    end
    if (handoff_o) begin
      ctrl.active       = 1'b1;
      ctrl.arming       = 1'b0;
      ctrl.carr_freq    = cmd_i.param.carr_freq;
      ctrl.code_freq    = cmd_i.param.code_freq;
      ctrl.dump_ms      = cmd_i.param.dump_ms;
      ctrl.overlay_wipe = cmd_i.param.overlay_wipe;
      ctrl.next_valid   = 1'b0;
      ctrl.state        = StateWidth'(CH_PULL_IN);
      ctrl.lock         = '0;
      ctrl.cn0          = '0;
    end
    if (arm_i) begin
      ctrl.arming = 1'b1;
    end
  end

  // Find the millisecond boundary crossed by the steps
  // The update and command steps make one move, so they cross at most one boundary together.
  assign running = ctrl.active && !ctrl.arming && !handoff_o;
  assign move = step_sum[StepWidth-1-:MoveWidth];
  assign ms_chip_sum = $signed({2'b00, nco_i.chip_in_ms}) + MsSumWidth'(move);
  assign cross_forward = running && ms_chip_sum >= MsSumWidth'(ChipsPerMs);
  assign cross_back = running && ms_chip_sum < 0;

  // Count a boundary crossed forward for the first time
  assign counted = cross_forward && !nco_i.rewound;
  assign ms_next = nco_i.ms_in_code + MsInCodeWidth'(1);
  assign step_epoch = ms_next == active_set_i.code_ms;
  assign ms_count_next = nco_i.ms_count == MsCountMax ? MsCountMax
      : nco_i.ms_count + DumpMsWidth'(1);
  assign step_dump_o = counted && (ms_count_next >= ctrl_i.dump_ms
      || (step_epoch && DumpMsWidth'(active_set_i.code_ms) >= ctrl_i.dump_ms));

  // Step 4, step dump
  // The command of this sample belongs to the next integration, so it sets restart again.
  always_comb begin
    ctrl_o = ctrl;
    if (step_dump_o) begin
      ctrl_o.restart = exec_i;
      if (ctrl.next_valid) begin
        ctrl_o.dump_ms      = ctrl.next_dump_ms;
        ctrl_o.overlay_wipe = ctrl.next_wipe;
        ctrl_o.next_valid   = 1'b0;
      end
    end
  end

  // Sum the phase steps of the update and the command
  assign code_step_sum = (update_apply ? (TapOffsetWidth + 1)'(update_i.code_step) : '0)
      + (nco_cmd ? (TapOffsetWidth + 1)'(cmd_i.param.code_step) : '0);
  assign step_sum = $signed({4'b0000, nco_i.code_frac[31:26]}) + StepWidth'(code_step_sum);
  assign update_carr_step = update_apply ? 33'(update_i.carr_step) : '0;
  assign cmd_carr_step = nco_cmd ? 33'($signed(cmd_i.param.carr_phase)) : '0;

  // Add the overlay step modulo the overlay length
  assign overlay_step_o = update_apply && update_i.overlay_step != '0;
  assign overlay_sum = OverlaySumWidth'(nco_i.overlay_index)
      + (overlay_step_o ? OverlaySumWidth'(update_i.overlay_step) : '0);
  assign overlay_wrap = OverlayIndexWidth'(overlay_sum - OverlaySumWidth'(wrap_set.overlay_len));
  assign overlay_stepped = overlay_sum >= OverlaySumWidth'(wrap_set.overlay_len)
      ? overlay_wrap : OverlayIndexWidth'(overlay_sum);

  // Find the handoff chip and mask index
  // The mask index is chip_in_ms mod 33. With chip_in_ms = 32 h + l and 32 = -1 mod 33, it is
  // l - h, plus 33 when negative.
  assign chip_high = cmd_i.param.chip_in_ms[ChipInMsWidth-1-:HighWidth];
  assign chip_low = cmd_i.param.chip_in_ms[LowWidth-1:0];
  assign hand_chip = (CodeLenWidth'(cmd_i.param.ms_in_code) << ChipsPerMsShift)
      - CodeLenWidth'(cmd_i.param.ms_in_code) + CodeLenWidth'(cmd_i.param.chip_in_ms);
  assign hand_mod_diff = $signed({2'b00, chip_low}) - $signed({2'b00, chip_high});
  assign hand_mod33 = hand_mod_diff < 0 ? Mod33Width'(hand_mod_diff + Mod33SumWidth'(MaskLen))
      : Mod33Width'(hand_mod_diff);
  assign handoff_chip_o = hand_chip;
  assign handoff_mod33_o = hand_mod33;

  // Position after the dump and the handoff
  always_comb begin
    nco = nco_i;
    nco.dump_due = 1'b0;
    if (dump) begin
      nco.ms_count = '0;
    end
    if (counted) begin
      nco.ms_count = step_dump_o ? '0 : ms_count_next;
    end
    if (cross_back) begin
      nco.rewound = 1'b1;
    end else if (cross_forward) begin
      nco.rewound = 1'b0;
    end
    nco.code_frac = {step_sum[5:0], nco_i.code_frac[25:0]};
    nco.overlay_index = overlay_stepped;
    move_o = move;
    carr_step_o = update_carr_step + cmd_carr_step;
    if (handoff_o) begin
      nco.carr_phase    = cmd_i.param.carr_phase;
      nco.carr_cycles   = '0;
      nco.code_frac     = cmd_i.param.code_frac;
      nco.chip          = hand_chip;
      nco.chip_in_ms    = cmd_i.param.chip_in_ms;
      nco.ms_in_code    = cmd_i.param.ms_in_code;
      nco.mod33         = hand_mod33;
      nco.period_count  = cmd_i.param.period_count;
      nco.overlay_index = cmd_i.param.overlay_index;
      nco.ms_count      = '0;
      nco.rewound       = 1'b0;
      move_o            = '0;
      carr_step_o       = '0;
    end
  end

  assign nco_o = nco;

  // Prepare the wrap of the counters for the move
  // A handoff has no move, so the candidates are taken before its position is loaded.
  assign code_len_o = (CodeLenWidth'(wrap_set.code_ms) << ChipsPerMsShift)
      - CodeLenWidth'(wrap_set.code_ms);
  assign period_up_o = nco_i.period_count + 32'd1;
  assign period_down_o = nco_i.period_count - 32'd1;
  assign overlay_next = OverlaySumWidth'(overlay_stepped) + OverlaySumWidth'(1);
  assign overlay_up_o = overlay_next == OverlaySumWidth'(wrap_set.overlay_len) ? '0
      : OverlayIndexWidth'(overlay_next);
  assign overlay_down_o = overlay_stepped == '0
      ? OverlayIndexWidth'(wrap_set.overlay_len - OverlayLenWidth'(1))
      : overlay_stepped - OverlayIndexWidth'(1);

  // Give a step dump the counters after the move
  assign record_period_o = step_dump_o && step_epoch ? period_up_o : nco_i.period_count;
  assign record_ms_in_code_o = !step_dump_o ? nco_i.ms_in_code : step_epoch ? '0 : ms_next;
  assign record_overlay_o = !step_dump_o ? nco_i.overlay_index
      : step_epoch ? overlay_up_o : overlay_stepped;

endmodule
