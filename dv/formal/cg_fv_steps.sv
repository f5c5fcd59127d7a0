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

  cg_update_t update;
  cg_engine_pkg::cg_ctrl_t ctrl;
  cg_settings_t set;
  cg_engine_pkg::cg_nco_t nco;
  logic handoff;
  logic discard;
  logic signed [3:0] move;
  logic signed [32:0] carr_step;
  logic shared;
  logic shared_nco;
  logic shared_stop;
  logic signed [StepSumWidth-1:0] step_expect;
  logic signed [32:0] carr_expect;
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
      .nco_i          (nco_i),
      .ctrl_i         (ctrl_i),
      .active_set_i   (set_i),
      .shadow_set_i   (set_i),
      .copy_i         (1'b0),
      .cmd_i          (cmd_i),
      .exec_i         (exec_i),
      .arm_i          (1'b0),
      .update_i       (update),
      .take_i         (take_i),
      .ctrl_o         (ctrl),
      .set_o          (set),
      .handoff_o      (handoff),
      .discard_o      (discard),
      .nco_o          (nco),
      .move_o         (move),
      .carr_step_o    (carr_step),
      .code_len_o     (),
      .period_up_o    (),
      .period_down_o  (),
      .overlay_up_o   (),
      .overlay_down_o (),
      .overlay_step_o (),
      .handoff_chip_o (),
      .handoff_mod33_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Find a shared sample with an update that applies
  assign shared = take_i && exec_i && update.cmd_seq == ctrl_i.cmd_seq;
  assign shared_nco = shared && cmd_i.kind == CMD_NCO;
  assign shared_stop = shared && cmd_i.kind == CMD_STOP;

  // Expect the host frequencies and the sum of both steps
  assign step_expect = $signed({4'b0000, nco_i.code_frac[31:26]}) +
      StepSumWidth'(update.code_step) + StepSumWidth'(cmd_i.param.code_step);
  assign carr_expect = 33'(update.carr_step) + 33'($signed(cmd_i.param.carr_phase));

  assign freq_ok = ctrl.carr_freq == cmd_i.param.carr_freq &&
      ctrl.code_freq == cmd_i.param.code_freq && ctrl.cmd_seq == ctrl_i.cmd_seq + 1'b1;
  assign steps_ok = carr_step == carr_expect && {move, nco.code_frac[31:26]} == step_expect;
  assign loop_ok = ctrl.state == update.state && ctrl.lock == update.lock &&
      ctrl.cn0 == update.cn0 && !discard;
  assign stage_ok = ctrl.next_valid && (cmd_i.param.stage ?
      ctrl.next_dump_ms == cmd_i.param.dump_ms && ctrl.next_wipe == cmd_i.param.overlay_wipe :
      ctrl.next_dump_ms == update.dump_ms && ctrl.next_wipe == update.overlay_wipe);

  // A stop after the update keeps the loop frequencies and idles the slot
  assign stop_ok = !ctrl.active && ctrl.state == StateWidth'(CH_IDLE) &&
      ctrl.carr_freq == update.carr_freq && ctrl.code_freq == update.code_freq &&
      carr_step == 33'(update.carr_step);

`ifdef FORMAL
  assert property (@(posedge clk) !shared_nco || freq_ok);
  assert property (@(posedge clk) !shared_nco || steps_ok);
  assert property (@(posedge clk) !shared_nco || loop_ok);
  assert property (@(posedge clk) !shared_nco || stage_ok);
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

  assert property (@(posedge clk) shared_stop |-> stop_ok)
  else $error("stop before the update on a shared sample");
`endif

endmodule
