// Loop update and host command on one sample

module cg_fv_steps (
    input logic                    clk,
    input cg_engine_pkg::cg_nco_t  nco_i,
    input cg_engine_pkg::cg_ctrl_t ctrl_i,
    input cg_pkg::cg_settings_t    set_i,
    input cg_engine_pkg::cg_cmd_t  cmd_i,
    input cg_pkg::cg_update_t      update_i,
    input logic                    take_i,
    input logic                    exec_i,
    input logic                    same_seq_i
);

  import cg_pkg::*;

  localparam int StepSumWidth = 10;
  localparam int ChipSumWidth = ChipInMsWidth + 2;
  localparam logic [DumpMsWidth-1:0] MsCountMax = '1;

  cg_update_t update;
  cg_engine_pkg::cg_ctrl_t ctrl;
  cg_settings_t set;
  cg_engine_pkg::cg_nco_t nco;
  logic handoff;
  logic discard;
  logic signed [3:0] move;
  logic signed [32:0] carr_step;
  logic step_dump;
  logic position_ok;
  logic shared;
  logic shared_nco;
  logic shared_stop;
  logic signed [StepSumWidth-1:0] step_expect;
  logic signed [32:0] carr_expect;
  logic signed [ChipSumWidth-1:0] chip_sum;
  logic forward;
  logic epoch;
  logic [DumpMsWidth-1:0] ms_count_next;
  logic dump_expect;
  logic [DumpMsWidth-1:0] staged_ms;
  logic staged_wipe;
  logic dump_ok;
  logic freq_ok;
  logic steps_ok;
  logic loop_ok;
  logic stage_ok;
  logic stop_ok;

  // Let the update belong to the current command sequence on request
  always_comb begin
    update = update_i;
    if (same_seq_i) begin
      update.cmd_seq = ctrl_i.cmd_seq;
    end
  end

  // Keep the ports of the move and wrap candidates open
  // verilator lint_off PINCONNECTEMPTY
  cg_engine_steps u_steps (
      .nco_i              (nco_i),
      .ctrl_i             (ctrl_i),
      .active_set_i       (set_i),
      .shadow_set_i       (set_i),
      .committed_i        (1'b0),
      .copy_i             (1'b0),
      .cmd_i              (cmd_i),
      .exec_i             (exec_i),
      .arm_i              (1'b0),
      .update_i           (update),
      .take_i             (take_i),
      .ctrl_o             (ctrl),
      .set_o              (set),
      .copy_o             (),
      .handoff_o          (handoff),
      .discard_o          (discard),
      .step_dump_o        (step_dump),
      .record_period_o    (),
      .record_ms_in_code_o(),
      .record_overlay_o   (),
      .nco_o              (nco),
      .move_o             (move),
      .carr_step_o        (carr_step),
      .code_len_o         (),
      .code_ms_o          (),
      .period_up_o        (),
      .period_down_o      (),
      .overlay_up_o       (),
      .overlay_down_o     (),
      .overlay_step_o     (),
      .handoff_chip_o     (),
      .handoff_mod33_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Find a shared sample with an update that applies
  // The position must be one the NCO can reach: chip_in_ms below 1023, and 0 on a dump sample.
  assign position_ok = nco_i.chip_in_ms < ChipInMsWidth'(ChipsPerMs) &&
      (!nco_i.dump_due || nco_i.chip_in_ms == '0);
  assign shared = take_i && exec_i && update.cmd_seq == ctrl_i.cmd_seq && position_ok;
  assign shared_nco = shared && cmd_i.kind == CMD_NCO;
  assign shared_stop = shared && cmd_i.kind == CMD_STOP;

  // Expect the host frequencies and the sum of both steps
  assign step_expect = $signed({4'b0000, nco_i.code_frac[31:26]}) +
      StepSumWidth'(update.code_step) + StepSumWidth'(cmd_i.param.code_step);
  assign carr_expect = 33'(update.carr_step) + 33'($signed(cmd_i.param.carr_phase));

  // Expect a step dump when the summed steps count a boundary that ends the integration
  assign chip_sum = $signed({2'b00, nco_i.chip_in_ms}) + ChipSumWidth'(step_expect >>> 6);
  assign forward = ctrl_i.active && !ctrl_i.arming && chip_sum >= ChipSumWidth'(ChipsPerMs);
  assign epoch = nco_i.ms_in_code == set_i.code_ms - MsInCodeWidth'(1);
  assign ms_count_next = nco_i.ms_count == MsCountMax ? MsCountMax
      : nco_i.ms_count + DumpMsWidth'(1);
  assign dump_expect = forward && !nco_i.rewound && (ms_count_next >= ctrl_i.dump_ms ||
      (epoch && ctrl_i.dump_ms <= DumpMsWidth'(set_i.code_ms)));
  assign dump_ok = step_dump == dump_expect;

  // Stage the command's period if it brings one, else the update's
  // A step dump takes the staged period at once, and the command restarts the next integration.
  assign staged_ms = cmd_i.param.stage ? cmd_i.param.dump_ms : update.dump_ms;
  assign staged_wipe = cmd_i.param.stage ? cmd_i.param.overlay_wipe : update.overlay_wipe;

  assign freq_ok = ctrl.carr_freq == cmd_i.param.carr_freq &&
      ctrl.code_freq == cmd_i.param.code_freq && ctrl.cmd_seq == ctrl_i.cmd_seq + 1'b1;
  assign steps_ok = carr_step == carr_expect && {move, nco.code_frac[31:26]} == step_expect;
  assign loop_ok = ctrl.state == update.state && ctrl.lock == update.lock &&
      ctrl.cn0 == update.cn0 && !discard;
  assign stage_ok = ctrl.restart && (dump_expect ?
      !ctrl.next_valid && ctrl.dump_ms == staged_ms && ctrl.overlay_wipe == staged_wipe :
      ctrl.next_valid && ctrl.next_dump_ms == staged_ms && ctrl.next_wipe == staged_wipe);

  // A stop after the update keeps the loop frequencies and idles the slot
  assign stop_ok = !ctrl.active && ctrl.state == StateWidth'(CH_IDLE) &&
      ctrl.carr_freq == update.carr_freq && ctrl.code_freq == update.code_freq &&
      carr_step == 33'(update.carr_step);

`ifdef FORMAL
  assert property (@(posedge clk) !shared_nco || freq_ok);
  assert property (@(posedge clk) !shared_nco || steps_ok);
  assert property (@(posedge clk) !shared_nco || loop_ok);
  assert property (@(posedge clk) !shared_nco || stage_ok);
  assert property (@(posedge clk) !shared_nco || dump_ok);
  assert property (@(posedge clk) !shared_stop || stop_ok);
`else
  assert property (@(posedge clk) shared_nco |-> freq_ok)
  else $error("host frequencies lost on a shared sample");

  assert property (@(posedge clk) shared_nco |-> steps_ok)
  else $error("phase steps not summed on a shared sample");

  assert property (@(posedge clk) shared_nco |-> loop_ok)
  else $error("loop state lost on a shared sample");

  assert property (@(posedge clk) shared_nco |-> stage_ok)
  else $error("staged dump period wrong on a shared sample");

  assert property (@(posedge clk) shared_nco |-> dump_ok)
  else $error("step dump %0b on a shared sample, expected %0b", step_dump, dump_expect);

  assert property (@(posedge clk) shared_stop |-> stop_ok)
  else $error("stop before the update on a shared sample");
`endif

endmodule
