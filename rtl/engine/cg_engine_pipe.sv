// Slot pipeline

module cg_engine_pipe #(
    parameter cg_pkg::cg_cfg_t Cfg = cg_pkg::CG_CFG,
    parameter type update_t = cg_pkg::cg_update_t,
    parameter type rep_req_t = cg_pkg::cg_rep_req_t,
    parameter type rep_rsp_t = cg_pkg::cg_rep_rsp_t,
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int NumTaps = cg_pkg::NumTaps,
    localparam int NumFlags = cg_engine_pkg::NumFlags
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  cg_pkg::cg_strobe_t                                    strobe_i,
    output logic                         [          NumSlots-1:0] read_select_o,
    input  cg_pkg::cg_settings_t                                  shadow_set_i,
    input  logic                                                  committed_i,
    input  cg_engine_pkg::cg_cmd_t                                cmd_i,
    output logic                                                  commit_clear_o,
    output logic                                                  cmd_clear_o,
    output logic                         [          NumFlags-1:0] flag_set_o,
    output logic                         [         SlotWidth-1:0] host_slot_o,
    input  update_t                                               update_i,
    input  logic                                                  update_pending_i,
    output logic                                                  update_clear_o,
    output logic                         [         SlotWidth-1:0] update_slot_o,
    output cg_engine_pkg::cg_ctrl_t      [          NumSlots-1:0] ctrl_o,
    output cg_pkg::cg_settings_t         [          NumSlots-1:0] active_set_o,
    output logic                         [          NumSlots-1:0] busy_o,
    output logic                         [cg_pkg::ApplyWidth-1:0] last_index_o,
    output rep_req_t                                              rep_req_o,
    input  rep_rsp_t                                              rep_rsp_i,
    output logic                                                  claim_valid_o,
    output logic                         [         SlotWidth-1:0] claim_slot_o,
    input  logic                                                  claim_ok_i,
    output logic                                                  meta_valid_o,
    output logic                         [         SlotWidth-1:0] meta_slot_o,
    output cg_engine_pkg::cg_dump_meta_t                          meta_o,
    output logic                                                  meas_write_o,
    output logic                                                  meas_bank_o,
    output logic                         [         SlotWidth-1:0] meas_slot_o,
    output cg_pkg::cg_meas_t                                      meas_o,
    output logic                                                  acc_valid_o,
    output logic                         [         SlotWidth-1:0] acc_slot_o,
    output logic                         [          NumSlots-1:0] acc_select_o,
    output logic                                                  acc_run_o,
    output logic                                                  acc_clear_o,
    output logic                                                  acc_keep_o,
    output cg_engine_pkg::cg_wipe_t      [           NumTaps-1:0] acc_add_o,
    input  logic                                                  saturated_i,
    output logic                                                  dump_overrun_o,
    output logic                                                  late_update_o
);

  import cg_pkg::*;
  import cg_engine_pkg::*;

  localparam int ArmLead = Cfg.handoff_refill;
  localparam int MoveWidth = 4;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(NumSlots - 1);

  // Read stage
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic [SampleWidth-1:0] sample;
    logic epoch;
    logic bank;
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
    cg_nco_t nco;
    cg_ctrl_t ctrl;
    cg_settings_t active_set;
    cg_settings_t shadow_set;
    logic committed;
    logic copy;
    cg_cmd_t cmd;
    logic exec;
    logic arm;
    update_t update;
    logic take;
    logic saturated;
    logic overlay_bit;
  } read_stage_t;

  // Step stage
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic epoch;
    logic bank;
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
    cg_ctrl_t ctrl;
    cg_settings_t set;
    logic run;
    logic arm;
    logic clear;
    logic keep;
    cg_nco_t nco;
    logic signed [MoveWidth-1:0] move;
    logic signed [32:0] carr_step;
    logic [CodeLenWidth-1:0] code_len;
    logic [MsInCodeWidth-1:0] move_code_ms;
    logic [31:0] period_up;
    logic [31:0] period_down;
    logic [OverlayIndexWidth-1:0] overlay_up;
    logic [OverlayIndexWidth-1:0] overlay_down;
    logic overlay_step;
    logic [ChipWidth-1:0] hand_chip;
    logic [Mod33Width-1:0] hand_mod33;
    logic [31:0] hand_frac;
    logic [OverlayIndexWidth-1:0] hand_overlay;
    logic hand_wipe;
  } step_stage_t;

  // Advance stage
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic epoch;
    logic bank;
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
    cg_ctrl_t ctrl;
    logic [MsInCodeWidth-1:0] code_ms;
    logic [OverlayLenWidth-1:0] overlay_len;
    logic run;
    logic clear;
    logic keep;
    cg_nco_t nco;
    logic signed [1:0] cycles_adjust;
    logic code_carry;
    logic [31:0] code_frac;
  } advance_stage_t;

  // Write-back stage
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic epoch;
    logic bank;
    cg_nco_t nco;
    logic signed [1:0] cycles_adjust;
    cg_meas_t meas;
  } write_stage_t;

  // Correlation stages
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic run;
    logic clear;
    logic keep;
    cg_wipe_t wipe;
  } corr_stage_t;

  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic run;
    logic clear;
    logic keep;
    cg_wipe_t [NumTaps-1:0] add;
  } acc_stage_t;

  // Slot state
  cg_nco_t [NumSlots-1:0] nco_q;
  cg_ctrl_t [NumSlots-1:0] ctrl_q;
  cg_settings_t [NumSlots-1:0] active_set_q;
  logic [NumSlots-1:0] prompt_overlay_q;

  // Sequencer
  logic [SampleWidth-1:0] sample_index_q;
  logic sample_epoch_q;
  logic sample_bank_q;
  logic signed [SampleBits-1:0] sample_i_q;
  logic signed [SampleBits-1:0] sample_q_q;
  logic [ApplyWidth-1:0] arm_index_q;
  logic [ApplyWidth-1:0] last_index_q;
  logic seq_run_q;
  logic [SlotWidth-1:0] seq_slot_q;
  logic [NumSlots-1:0] seq_select_q;

  // Stage registers
  read_stage_t s1_q;
  step_stage_t s2_q;
  advance_stage_t s3_q;
  write_stage_t s4_q;
  corr_stage_t s4_corr_q;
  corr_stage_t s5_q;
  corr_stage_t s6_q;
  acc_stage_t s7_q;
  logic [NumSlots-1:0] acc_select_q;
  rep_req_t rep_req_q;
  logic dump_overrun_q;
  logic late_update_q;

  // Read-stage signals
  read_stage_t s0;
  cg_nco_t s0_nco;
  cg_ctrl_t s0_ctrl;
  cg_settings_t s0_active_set;
  cg_settings_t s0_shadow_set;
  update_t s0_update;
  cg_cmd_t s0_cmd;
  logic s0_committed;
  logic s0_saturated;
  logic s0_update_pending;
  logic [ApplyWidth-1:0] update_distance;
  logic stop_now;

  // Step-stage signals
  cg_ctrl_t s1_ctrl;
  cg_settings_t s1_set;
  logic s1_copy;
  logic s1_handoff;
  logic s1_discard;
  logic s1_dump;
  logic s1_step_dump;
  logic s1_claim;
  logic s1_keep;
  logic s1_late;
  logic [31:0] s1_record_period;
  logic [MsInCodeWidth-1:0] s1_record_ms_in_code;
  logic [OverlayIndexWidth-1:0] s1_record_overlay;
  cg_nco_t s1_nco;
  logic signed [MoveWidth-1:0] s1_move;
  logic signed [32:0] s1_carr_step;
  logic [CodeLenWidth-1:0] s1_code_len;
  logic [MsInCodeWidth-1:0] s1_code_ms;
  logic [31:0] s1_period_up;
  logic [31:0] s1_period_down;
  logic [OverlayIndexWidth-1:0] s1_overlay_up;
  logic [OverlayIndexWidth-1:0] s1_overlay_down;
  logic s1_overlay_step;
  logic [ChipWidth-1:0] s1_hand_chip;
  logic [Mod33Width-1:0] s1_hand_mod33;
  step_stage_t s1_next;

  // Move and advance signals
  cg_nco_t s2_moved;
  logic s2_carr_carry;
  logic [31:0] s2_carr_phase;
  logic s2_code_carry;
  logic [31:0] s2_code_frac;
  advance_stage_t s2_next;
  rep_req_t s2_req;
  logic [31:0] s3_cycles;
  cg_nco_t s3_nco;
  logic signed [1:0] s3_cycles_adjust;
  cg_wipe_t s3_wipe;
  write_stage_t s3_next;
  cg_wipe_t [NumTaps-1:0] s6_add;

  // Start the slot sequence on a strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_index_q <= '0;
      sample_epoch_q <= 1'b0;
      sample_bank_q <= 1'b0;
      sample_i_q <= '0;
      sample_q_q <= '0;
      arm_index_q  <= '0;
      last_index_q <= '1;
      seq_run_q    <= 1'b0;
      seq_slot_q   <= '0;
      seq_select_q <= '0;
    end else if (strobe_i.valid) begin
      sample_index_q <= strobe_i.index;
      sample_epoch_q <= strobe_i.epoch;
      sample_bank_q <= strobe_i.epoch_bank;
      sample_i_q <= strobe_i.i;
      sample_q_q <= strobe_i.q;
      arm_index_q  <= strobe_i.index[ApplyWidth-1:0] + ApplyWidth'(ArmLead);
      last_index_q <= strobe_i.index[ApplyWidth-1:0];
      seq_run_q    <= 1'b1;
      seq_slot_q   <= '0;
      seq_select_q <= NumSlots'(1);
    end else if (seq_run_q) begin
      seq_run_q    <= seq_slot_q != LastSlot;
      seq_slot_q   <= seq_slot_q + SlotWidth'(1);
      seq_select_q <= seq_select_q << 1;
    end
  end

  assign last_index_o = last_index_q;

  // Read the slot
  cg_engine_pick #(
      .item_t(cg_nco_t)
  ) u_nco_pick (
      .items_i (nco_q),
      .select_i(seq_select_q),
      .item_o  (s0_nco)
  );

  cg_engine_pick #(
      .item_t(cg_ctrl_t)
  ) u_ctrl_pick (
      .items_i (ctrl_q),
      .select_i(seq_select_q),
      .item_o  (s0_ctrl)
  );

  cg_engine_pick #(
      .item_t(cg_settings_t)
  ) u_active_set_pick (
      .items_i (active_set_q),
      .select_i(seq_select_q),
      .item_o  (s0_active_set)
  );

  // Take the host-owned rows of the slot
  // Their arrays live outside the pipeline, which reads them through this select.
  assign read_select_o = seq_select_q;
  assign s0_shadow_set = shadow_set_i;
  assign s0_cmd = cmd_i;
  assign s0_update = update_i;
  assign s0_committed = committed_i;
  assign s0_saturated = saturated_i;
  assign s0_update_pending = update_pending_i;

  // Decide what meets the slot on this sample
  assign update_distance = sample_index_q[ApplyWidth-1:0] - s0_update.apply;

  always_comb begin
    s0.valid = seq_run_q;
    s0.slot = seq_slot_q;
    s0.sample = sample_index_q;
    s0.epoch = sample_epoch_q;
    s0.bank = sample_bank_q;
    s0.i = sample_i_q;
    s0.q = sample_q_q;
    s0.nco = s0_nco;
    s0.ctrl = s0_ctrl;
    s0.active_set = s0_active_set;
    s0.shadow_set = s0_shadow_set;
    s0.committed = s0_committed;
    s0.cmd = s0_cmd;
    s0.update = s0_update;
    s0.saturated = s0_saturated;
    s0.overlay_bit = prompt_overlay_q[seq_slot_q];

    // Take an update on its apply sample or, when it came late, on the next one
    s0.take = seq_run_q && s0_update_pending && !update_distance[ApplyWidth-1];

    // Execute a command on its apply sample and arm a handoff before it
    s0.exec = seq_run_q && s0_cmd.kind != CMD_NONE
        && s0_cmd.param.apply == sample_index_q[ApplyWidth-1:0];
    s0.arm = seq_run_q && s0_cmd.kind == CMD_HANDOFF && s0_cmd.param.apply == arm_index_q;
    s0.copy = s0_committed && (s0.nco.dump_due || s0.arm);
  end

  // Empty the pending update register in the read cycle
  // Arriving updates are written in the same cycle, so the clear must not wait for a later
  // stage.
  assign stop_now = s0.exec && s0_cmd.kind == CMD_STOP;
  assign update_clear_o = s0.take || (seq_run_q && (stop_now || s0.arm));
  assign update_slot_o = seq_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q <= s0;
    end
  end

  // Apply steps 1 to 3
  cg_engine_steps #(
      .update_t(update_t)
  ) u_steps (
      .nco_i              (s1_q.nco),
      .ctrl_i             (s1_q.ctrl),
      .active_set_i       (s1_q.active_set),
      .shadow_set_i       (s1_q.shadow_set),
      .committed_i        (s1_q.committed),
      .copy_i             (s1_q.copy),
      .cmd_i              (s1_q.cmd),
      .exec_i             (s1_q.exec),
      .arm_i              (s1_q.arm),
      .update_i           (s1_q.update),
      .take_i             (s1_q.take),
      .ctrl_o             (s1_ctrl),
      .set_o              (s1_set),
      .copy_o             (s1_copy),
      .handoff_o          (s1_handoff),
      .discard_o          (s1_discard),
      .step_dump_o        (s1_step_dump),
      .record_period_o    (s1_record_period),
      .record_ms_in_code_o(s1_record_ms_in_code),
      .record_overlay_o   (s1_record_overlay),
      .nco_o              (s1_nco),
      .move_o             (s1_move),
      .carr_step_o        (s1_carr_step),
      .code_len_o         (s1_code_len),
      .code_ms_o          (s1_code_ms),
      .period_up_o        (s1_period_up),
      .period_down_o      (s1_period_down),
      .overlay_up_o       (s1_overlay_up),
      .overlay_down_o     (s1_overlay_down),
      .overlay_step_o     (s1_overlay_step),
      .handoff_chip_o     (s1_hand_chip),
      .handoff_mod33_o    (s1_hand_mod33)
  );

  assign s1_dump = s1_q.valid && s1_q.nco.dump_due;

  // Claim the dump buffer entry for either kind of dump
  // The claim waits for this stage because a step dump is known only after the step sums.
  assign s1_claim = s1_dump || (s1_q.valid && s1_step_dump);
  assign s1_keep = s1_claim && claim_ok_i;
  assign claim_valid_o = s1_claim;
  assign claim_slot_o = s1_q.slot;

  // Flag an update taken after its apply sample
  assign s1_late = s1_q.valid && s1_q.take && s1_q.update.apply != s1_q.sample[ApplyWidth-1:0];

  // Write the record fields into the claimed entry
  assign meta_valid_o = s1_keep;
  assign meta_slot_o = s1_q.slot;

  always_comb begin
    meta_o.sample        = s1_q.sample;
    meta_o.period_count  = s1_record_period;
    meta_o.ms_in_code    = s1_record_ms_in_code;
    meta_o.overlay_index = s1_record_overlay;
    meta_o.carr_freq     = s1_q.ctrl.carr_freq;
    meta_o.code_freq     = s1_q.ctrl.code_freq;
    meta_o.settings      = s1_q.active_set;
    meta_o.dump_ms       = s1_q.ctrl.dump_ms;
    meta_o.overlay_wipe  = s1_q.ctrl.overlay_wipe;
    meta_o.saturated     = s1_q.saturated;
    meta_o.restart       = s1_q.ctrl.restart;
    meta_o.cmd_seq       = s1_q.ctrl.cmd_seq;
    meta_o.state         = s1_q.ctrl.state;
    meta_o.overlay_bit   = s1_q.overlay_bit;
  end

  // Return consumed host state and raise channel flags
  assign commit_clear_o = s1_q.valid && s1_copy;
  assign cmd_clear_o = s1_q.valid && s1_q.exec;
  assign host_slot_o = s1_q.slot;

  always_comb begin
    flag_set_o = '0;
    flag_set_o[cg_engine_pkg::FlagDumpOverrun] = s1_claim && !claim_ok_i;
    flag_set_o[cg_engine_pkg::FlagLateUpdate] = s1_late;
    flag_set_o[cg_engine_pkg::FlagUpdateDiscard] = s1_q.valid && s1_discard;
  end

  // Write back the control state and the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        ctrl_q[slot]       <= '0;
        active_set_q[slot] <= cg_engine_pkg::SettingsReset;
      end
    end else if (s1_q.valid) begin
      ctrl_q[s1_q.slot]       <= s1_ctrl;
      active_set_q[s1_q.slot] <= s1_set;
    end
  end

  always_comb begin
    s1_next.valid        = s1_q.valid;
    s1_next.slot         = s1_q.slot;
    s1_next.epoch        = s1_q.epoch;
    s1_next.bank         = s1_q.bank;
    s1_next.i            = s1_q.i;
    s1_next.q            = s1_q.q;
    s1_next.ctrl         = s1_ctrl;
    s1_next.set          = s1_set;
    s1_next.run          = s1_ctrl.active && !s1_ctrl.arming;
    s1_next.arm          = s1_q.arm;
    s1_next.clear        = s1_q.nco.dump_due || s1_step_dump || s1_handoff;
    s1_next.keep         = s1_keep;
    s1_next.nco          = s1_nco;
    s1_next.move         = s1_move;
    s1_next.carr_step    = s1_carr_step;
    s1_next.code_len     = s1_code_len;
    s1_next.move_code_ms = s1_code_ms;
    s1_next.period_up    = s1_period_up;
    s1_next.period_down  = s1_period_down;
    s1_next.overlay_up   = s1_overlay_up;
    s1_next.overlay_down = s1_overlay_down;
    s1_next.overlay_step = s1_q.valid && s1_overlay_step;
    s1_next.hand_chip    = s1_hand_chip;
    s1_next.hand_mod33   = s1_hand_mod33;
    s1_next.hand_frac    = s1_q.cmd.param.code_frac;
    s1_next.hand_overlay = s1_q.cmd.param.overlay_index;
    s1_next.hand_wipe    = s1_q.cmd.param.overlay_wipe;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q           <= '0;
      dump_overrun_q <= 1'b0;
      late_update_q  <= 1'b0;
    end else begin
      s2_q           <= s1_next;
      dump_overrun_q <= flag_set_o[cg_engine_pkg::FlagDumpOverrun];
      late_update_q  <= flag_set_o[cg_engine_pkg::FlagLateUpdate];
    end
  end

  assign dump_overrun_o = dump_overrun_q;
  assign late_update_o  = late_update_q;

  // Move the code counters by the phase step
  cg_engine_code_move u_code_move (
      .nco_i         (s2_q.nco),
      .move_i        (s2_q.move),
      .code_len_i    (s2_q.code_len),
      .code_ms_i     (s2_q.move_code_ms),
      .period_up_i   (s2_q.period_up),
      .period_down_i (s2_q.period_down),
      .overlay_up_i  (s2_q.overlay_up),
      .overlay_down_i(s2_q.overlay_down),
      .nco_o         (s2_moved)
  );

  // Add the carrier step and the code increment
  assign {s2_carr_carry, s2_carr_phase} = {1'b0, s2_q.nco.carr_phase}
      + {1'b0, s2_q.carr_step[31:0]};
  assign {s2_code_carry, s2_code_frac} = {1'b0, s2_q.nco.code_frac} + {1'b0, s2_q.ctrl.code_freq};

  always_comb begin
    s2_next.valid          = s2_q.valid;
    s2_next.slot           = s2_q.slot;
    s2_next.epoch          = s2_q.epoch;
    s2_next.bank           = s2_q.bank;
    s2_next.i              = s2_q.i;
    s2_next.q              = s2_q.q;
    s2_next.ctrl           = s2_q.ctrl;
    s2_next.code_ms        = s2_q.set.code_ms;
    s2_next.overlay_len    = s2_q.set.overlay_len;
    s2_next.run            = s2_q.run;
    s2_next.clear          = s2_q.clear;
    s2_next.keep           = s2_q.keep;
    s2_next.nco            = s2_moved;
    s2_next.nco.carr_phase = s2_carr_phase;
    s2_next.cycles_adjust  = $signed({1'b0, s2_carr_carry}) - $signed({1'b0, s2_q.carr_step[32]});
    s2_next.code_carry     = s2_code_carry;
    s2_next.code_frac      = s2_code_frac;
  end

  // Request the replica at the position after the steps
  // While a handoff arms, the request carries the new position, so the replica window does not
  // follow the stopped slot.
  always_comb begin
    s2_req = '0;
    s2_req.valid = s2_q.valid;
    s2_req.slot = s2_q.slot;
    s2_req.load = s2_q.valid && s2_q.arm;
    s2_req.hold = !s2_q.run;
    s2_req.settings = s2_q.set;
    if (s2_q.ctrl.arming) begin
      s2_req.chip          = s2_q.hand_chip;
      s2_req.mod33         = s2_q.hand_mod33;
      s2_req.frac          = s2_q.hand_frac;
      s2_req.overlay_index = s2_q.hand_overlay;
      s2_req.overlay_wipe  = s2_q.hand_wipe;
    end else begin
      s2_req.chip          = s2_moved.chip;
      s2_req.mod33         = s2_moved.mod33;
      s2_req.frac          = s2_q.nco.code_frac;
      s2_req.overlay_index = s2_moved.overlay_index;
      s2_req.overlay_wipe  = s2_q.ctrl.overlay_wipe;
      s2_req.overlay_step  = s2_q.overlay_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_q      <= '0;
      rep_req_q <= '0;
    end else begin
      s3_q      <= s2_next;
      rep_req_q <= s2_req;
    end
  end

  assign rep_req_o = rep_req_q;

  // Finish the carrier step and advance the NCOs
  assign s3_cycles = s3_q.nco.carr_cycles + 32'(s3_q.cycles_adjust);

  cg_engine_advance u_advance (
      .nco_i          (s3_q.nco),
      .run_i          (s3_q.run),
      .code_carry_i   (s3_q.code_carry),
      .code_frac_i    (s3_q.code_frac),
      .carr_freq_i    (s3_q.ctrl.carr_freq),
      .code_ms_i      (s3_q.code_ms),
      .dump_ms_i      (s3_q.ctrl.dump_ms),
      .overlay_len_i  (s3_q.overlay_len),
      .nco_o          (s3_nco),
      .cycles_adjust_o(s3_cycles_adjust)
  );

  // Wipe off the carrier at the stepped phase
  cg_engine_wipeoff u_wipeoff (
      .phase_i(s3_q.nco.carr_phase[31:28]),
      .i_i    (s3_q.i),
      .q_i    (s3_q.q),
      .wipe_o (s3_wipe)
  );

  always_comb begin
    s3_next.valid = s3_q.valid;
    s3_next.slot = s3_q.slot;
    s3_next.epoch = s3_q.epoch;
    s3_next.bank = s3_q.bank;
    s3_next.nco = s3_nco;
    s3_next.nco.carr_cycles = s3_cycles;
    s3_next.cycles_adjust = s3_cycles_adjust;
    s3_next.meas.active = s3_q.ctrl.active;
    s3_next.meas.state = s3_q.ctrl.state;
    s3_next.meas.lock = s3_q.ctrl.lock;
    s3_next.meas.cn0 = s3_q.ctrl.cn0;
    s3_next.meas.period_count = s3_q.nco.period_count;
    s3_next.meas.chip = s3_q.nco.chip;
    s3_next.meas.code_frac = s3_q.nco.code_frac;
    s3_next.meas.carr_cycles = s3_cycles;
    s3_next.meas.carr_frac = s3_q.nco.carr_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q <= '0;
      s4_corr_q <= '0;
      s5_q <= '0;
    end else begin
      s4_q <= s3_next;
      s4_corr_q.valid <= s3_q.valid;
      s4_corr_q.slot <= s3_q.slot;
      s4_corr_q.run <= s3_q.run;
      s4_corr_q.clear <= s3_q.clear;
      s4_corr_q.keep <= s3_q.keep;
      s4_corr_q.wipe <= s3_wipe;
      s5_q <= s4_corr_q;
    end
  end

  // Write back the NCO state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        nco_q[slot] <= '0;
      end
    end else if (s4_q.valid) begin
      nco_q[s4_q.slot] <= s4_q.nco;
      nco_q[s4_q.slot].carr_cycles <= s4_q.nco.carr_cycles + 32'(s4_q.cycles_adjust);
    end
  end

  // Latch the measurement on an epoch
  assign meas_write_o = s4_q.valid && s4_q.epoch;
  assign meas_bank_o = s4_q.bank;
  assign meas_slot_o = s4_q.slot;
  assign meas_o = s4_q.meas;

  // Form the tap products when the replica answers
  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      s6_add[tap] = '0;
      if (s6_q.run && rep_rsp_i.tap[tap].nonzero) begin
        s6_add[tap].i = rep_rsp_i.tap[tap].negative ? -s6_q.wipe.i : s6_q.wipe.i;
        s6_add[tap].q = rep_rsp_i.tap[tap].negative ? -s6_q.wipe.q : s6_q.wipe.q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_q <= '0;
      s7_q <= '0;
      acc_select_q <= '0;
    end else begin
      s6_q <= s5_q;
      s7_q.valid <= s6_q.valid;
      s7_q.slot <= s6_q.slot;
      acc_select_q <= s6_q.valid ? slot_select(s6_q.slot) : '0;
      s7_q.run <= s6_q.run;
      s7_q.clear <= s6_q.clear;
      s7_q.keep <= s6_q.keep;
      s7_q.add <= s6_add;
    end
  end

  // Keep the raw prompt overlay bit of the last correlated sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_overlay_q <= '0;
    end else if (s6_q.valid && s6_q.run) begin
      prompt_overlay_q[s6_q.slot] <= rep_rsp_i.overlay;
    end
  end

  assign acc_valid_o = s7_q.valid;
  assign acc_slot_o = s7_q.slot;
  assign acc_select_o = acc_select_q;
  assign acc_run_o = s7_q.run;
  assign acc_clear_o = s7_q.clear;
  assign acc_keep_o = s7_q.keep;
  assign acc_add_o = s7_q.add;

  // Mark the slots in flight
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      busy_o[slot] = (seq_run_q && seq_slot_q == SlotWidth'(slot))
          || (s1_q.valid && s1_q.slot == SlotWidth'(slot))
          || (s2_q.valid && s2_q.slot == SlotWidth'(slot))
          || (s3_q.valid && s3_q.slot == SlotWidth'(slot))
          || (s4_q.valid && s4_q.slot == SlotWidth'(slot))
          || (s5_q.valid && s5_q.slot == SlotWidth'(slot))
          || (s6_q.valid && s6_q.slot == SlotWidth'(slot))
          || (s7_q.valid && s7_q.slot == SlotWidth'(slot));
    end
  end

  // Export the slot state for register reads
  assign ctrl_o = ctrl_q;
  assign active_set_o = active_set_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  logic [SampleWidth-1:0] seen_index_q[NumSlots];
  logic [NumSlots-1:0] seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (seq_run_q) begin
      seen_q[seq_slot_q] <= 1'b1;
      seen_index_q[seq_slot_q] <= sample_index_q;
    end
  end

  // Keep strobes at least one slot round apart
  assert property (@(posedge clk) disable iff (!rst_n)
                   strobe_i.valid |=> !strobe_i.valid [* (NumSlots - 1)])
  else $error("strobes closer than %0d cycles", NumSlots);

  // Visit every slot once per strobe, in order
  assert property (@(posedge clk) disable iff (!rst_n)
                   strobe_i.valid |=> seq_run_q && seq_slot_q == '0)
  else $error("slot sequence did not start at slot 0");

  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_run_q && seq_slot_q != LastSlot |=>
                   seq_run_q && seq_slot_q == $past(
      seq_slot_q
  ) + SlotWidth'(1))
  else $error("slot sequence skipped or repeated a slot");

  assert property (@(posedge clk) disable iff (!rst_n) seq_run_q && seq_slot_q == '0 |-> $past(
      strobe_i.valid
  ))
  else $error("slot sequence started without a strobe");

  // Process consecutive samples in every slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_run_q && seen_q[seq_slot_q]
                   |-> sample_index_q == seen_index_q[seq_slot_q] + SampleWidth'(1))
  else $error("slot %0d skipped or repeated a sample", seq_slot_q);

  // Never dump twice on one sample
  assert property (@(posedge clk) disable iff (!rst_n) s1_dump |-> !s1_step_dump)
  else $error("slot %0d dumps in step 1 and at its step", s1_q.slot);

  // Dump every millisecond boundary of a slot at most once
  // The record counters name the millisecond that the dump starts. A handoff starts the count
  // again.
  logic [31:0] dumped_period_q[NumSlots];
  logic [MsInCodeWidth-1:0] dumped_ms_q[NumSlots];
  logic [NumSlots-1:0] dumped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dumped_q <= '0;
    end else if (s1_q.valid && s1_handoff) begin
      dumped_q[s1_q.slot] <= 1'b0;
    end else if (s1_claim) begin
      dumped_q[s1_q.slot] <= 1'b1;
      dumped_period_q[s1_q.slot] <= s1_record_period;
      dumped_ms_q[s1_q.slot] <= s1_record_ms_in_code;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_claim && dumped_q[s1_q.slot]
                   |-> dumped_period_q[s1_q.slot] != s1_record_period
                       || dumped_ms_q[s1_q.slot] != s1_record_ms_in_code)
  else
    $error(
        "slot %0d dumped the boundary of period %0d ms %0d twice",
        s1_q.slot,
        s1_record_period,
        s1_record_ms_in_code
    );

  // Meet the replica response with its request
  assert property (@(posedge clk) disable iff (!rst_n)
                   s6_q.valid |-> rep_rsp_i.valid && rep_rsp_i.slot == s6_q.slot)
  else $error("replica response out of step with the pipeline");

  // Keep the one-hot selects in step with the slot numbers
  assert property (@(posedge clk) disable iff (!rst_n) seq_select_q == (seq_run_q ? slot_select(
      seq_slot_q
  ) : '0))
  else $error("sequencer select out of step with slot %0d", seq_slot_q);

  assert property (@(posedge clk) disable iff (!rst_n) acc_select_q == (s7_q.valid ? slot_select(
      s7_q.slot
  ) : '0))
  else $error("accumulator select out of step with slot %0d", s7_q.slot);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
