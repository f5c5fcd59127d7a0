// Channel registers

module cg_engine_regs #(
    parameter cg_pkg::cg_cfg_t Cfg = cg_pkg::CG_CFG,
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int NumFlags = cg_engine_pkg::NumFlags,
    localparam int ApplyWidth = cg_pkg::ApplyWidth
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  reg_req_t                                 reg_req_i,
    output reg_rsp_t                                 reg_rsp_o,
    input  logic                    [  NumSlots-1:0] busy_i,
    input  logic                    [ApplyWidth-1:0] last_index_i,
    input  cg_engine_pkg::cg_ctrl_t [  NumSlots-1:0] ctrl_i,
    input  cg_pkg::cg_settings_t    [  NumSlots-1:0] active_set_i,
    input  logic                    [  NumSlots-1:0] update_pending_i,
    input  logic                                     meas_full_i,
    input  logic                                     meas_port_busy_i,
    output logic                    [ SlotWidth-1:0] meas_slot_o,
    input  cg_pkg::cg_meas_t                         meas_i,
    input  logic                                     commit_clear_i,
    input  logic                                     cmd_clear_i,
    input  logic                    [  NumFlags-1:0] flag_set_i,
    input  logic                    [ SlotWidth-1:0] pipe_slot_i,
    input  logic                                     overrun_i,
    input  logic                    [ SlotWidth-1:0] overrun_slot_i,
    output cg_pkg::cg_settings_t    [  NumSlots-1:0] shadow_set_o,
    output logic                    [  NumSlots-1:0] committed_o,
    output cg_engine_pkg::cg_cmd_t  [  NumSlots-1:0] cmd_o
);

  import cg_pkg::*;
  import cg_engine_pkg::*;

  localparam int HostSlotWidth = 4;
  localparam int DataWidth = HostDataWidth;
  localparam int LeadMin = Cfg.host_lead;
  localparam int LeadMinShift = $clog2(LeadMin);
  localparam logic signed [TapOffsetWidth-1:0] OffsetMax = TapOffsetWidth'(Cfg.max_tap_offset);
  localparam logic [MsInCodeWidth-1:0] CodeMsMax = MsInCodeWidth'(Cfg.max_code_ms);
  localparam logic [OverlayLenWidth-1:0] OverlayLenMax = OverlayLenWidth'(Cfg.max_overlay_len);

  typedef enum logic [1:0] {
    BusIdle,
    BusRespond
  } bus_state_e;

  typedef logic [DataWidth-1:0] word_t;

  bus_state_e state_q;
  logic rsp_error_q;
  word_t rsp_data_q;

  cg_settings_t [NumSlots-1:0] shadow_q;
  logic [NumSlots-1:0] committed_q;
  cg_cmd_param_t [NumSlots-1:0] param_q;
  cg_cmd_t [NumSlots-1:0] pending_q;
  logic [NumSlots-1:0][NumFlags-1:0] flags_q;
  logic [NumSlots-1:0][NumFlags-1:0] flags_next;
  logic [NumSlots-1:0][3:0] status_items;
  logic slot_busy;
  logic slot_committed;
  logic slot_update_pending;
  logic [NumFlags-1:0] slot_flags;
  cg_settings_t slot_active_set;

  logic [HostSlotWidth-1:0] host_slot;
  logic [SlotWidth-1:0] slot;
  logic [NumSlots-1:0] slot_select_host;
  logic [7:0] offset;
  logic slot_ok;
  logic meas_offset;
  logic access;
  logic write;
  word_t wdata;
  logic error;
  word_t rdata;

  cg_settings_t shadow;
  cg_settings_t shadow_next;
  cg_cmd_param_t param;
  cg_cmd_param_t param_next;
  // The host sees no dump period fields of the control state.
  // verilator lint_off UNUSEDSIGNAL
  cg_ctrl_t ctrl;
  // verilator lint_on UNUSEDSIGNAL
  logic pending;
  logic [ApplyWidth-1:0] lead;
  logic lead_ok;
  logic setting_ok;
  logic shadow_write;
  logic commit_write;
  logic param_write;
  logic issue_write;
  logic flags_write;

  // Check a tap offset
  function automatic logic offset_ok(input logic [7:0] value);
    return $signed(value) <= OffsetMax && $signed(value) >= -OffsetMax;
  endfunction

  // Lay out a setting register
  function automatic word_t setting_word(input cg_settings_t set, input logic [7:0] reg_offset);
    word_t word;
    word = '0;
    unique case (reg_offset)
      RegSetReplica: begin
        word[1:0]  = set.pilot_sel;
        word[2]    = set.b6_blank;
        word[3]    = set.b6_invert;
        word[7:4]  = set.code_ms;
        word[19:8] = set.overlay_len;
      end
      RegSetMaskLo: word = set.mask[31:0];
      RegSetMaskHi: word[0] = set.mask[32];
      RegSetTaps: word = {set.off_vl, set.off_l, set.off_e, set.off_ve};
      RegSetTaps6: word[15:0] = {set.off_l6, set.off_e6};
      RegSetWeights: word = {set.beta, set.rho};
      RegSetTlp: begin
        word[7:0] = set.tlp_mode;
        word[8]   = set.coef_bank;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Decode the request
  assign host_slot = reg_req_i.addr[11:8];
  assign slot = SlotWidth'(host_slot);
  assign slot_select_host = slot_select(slot);
  assign offset = reg_req_i.addr[7:0];
  assign slot_ok = host_slot < HostSlotWidth'(NumSlots);
  assign write = reg_req_i.write;
  assign wdata = reg_req_i.wdata;

  // Leave the latch read port to the record writer for a cycle
  assign meas_offset = offset >= RegMeasPeriod && offset <= RegMeasState;

  // Wait while the slot is in the pipeline
  // An access therefore falls between two samples of its slot, and every sample sees either all
  // or none of a write.
  assign access = state_q == BusIdle && reg_req_i.valid && (!slot_ok || !slot_busy) &&
      !(meas_port_busy_i && meas_offset);

  // Read the addressed slot
  always_comb begin
    for (int entry = 0; entry < NumSlots; entry++) begin
      status_items[entry] = {
        busy_i[entry],
        committed_q[entry],
        update_pending_i[entry],
        pending_q[entry].kind != CMD_NONE
      };
    end
  end

  cg_engine_pick #(
      .item_t(logic [3:0])
  ) u_status_pick (
      .items_i (status_items),
      .select_i(slot_select_host),
      .item_o  ({slot_busy, slot_committed, slot_update_pending, pending})
  );

  cg_engine_pick #(
      .item_t(cg_settings_t)
  ) u_shadow_pick (
      .items_i (shadow_q),
      .select_i(slot_select_host),
      .item_o  (shadow)
  );

  cg_engine_pick #(
      .item_t(cg_settings_t)
  ) u_active_set_pick (
      .items_i (active_set_i),
      .select_i(slot_select_host),
      .item_o  (slot_active_set)
  );

  cg_engine_pick #(
      .item_t(cg_cmd_param_t)
  ) u_param_pick (
      .items_i (param_q),
      .select_i(slot_select_host),
      .item_o  (param)
  );



  cg_engine_pick #(
      .item_t(cg_ctrl_t)
  ) u_ctrl_pick (
      .items_i (ctrl_i),
      .select_i(slot_select_host),
      .item_o  (ctrl)
  );

  cg_engine_pick #(
      .item_t(logic [NumFlags-1:0])
  ) u_flags_pick (
      .items_i (flags_q),
      .select_i(slot_select_host),
      .item_o  (slot_flags)
  );


  assign meas_slot_o = slot;

  // Check the lead of a command
  assign lead = param.apply - last_index_i;
  assign lead_ok = !lead[ApplyWidth-1] && |lead[ApplyWidth-2:LeadMinShift];

  // Check the fields of a setting write
  always_comb begin
    setting_ok = 1'b1;
    unique case (offset)
      RegSetReplica: begin
        setting_ok = wdata[7:4] != '0 && wdata[7:4] <= CodeMsMax
            && wdata[19:8] != '0 && wdata[19:8] <= OverlayLenMax;
      end
      RegSetTaps: begin
        setting_ok = offset_ok(wdata[7:0]) && offset_ok(wdata[15:8]) && offset_ok(wdata[23:16]) &&
            offset_ok(wdata[31:24]);
      end
      RegSetTaps6: setting_ok = offset_ok(wdata[7:0]) && offset_ok(wdata[15:8]);
      default: setting_ok = 1'b1;
    endcase
  end

  // Merge a setting write into the shadow set
  always_comb begin
    shadow_next = shadow;
    unique case (offset)
      RegSetReplica: begin
        shadow_next.pilot_sel   = wdata[1:0];
        shadow_next.b6_blank    = wdata[2];
        shadow_next.b6_invert   = wdata[3];
        shadow_next.code_ms     = wdata[7:4];
        shadow_next.overlay_len = wdata[19:8];
      end
      RegSetMaskLo: shadow_next.mask[31:0] = wdata;
      RegSetMaskHi: shadow_next.mask[32] = wdata[0];
      RegSetTaps: begin
        shadow_next.off_ve = wdata[7:0];
        shadow_next.off_e  = wdata[15:8];
        shadow_next.off_l  = wdata[23:16];
        shadow_next.off_vl = wdata[31:24];
      end
      RegSetTaps6: begin
        shadow_next.off_e6 = wdata[7:0];
        shadow_next.off_l6 = wdata[15:8];
      end
      RegSetWeights: begin
        shadow_next.rho  = wdata[15:0];
        shadow_next.beta = wdata[31:16];
      end
      RegSetTlp: begin
        shadow_next.tlp_mode  = wdata[7:0];
        shadow_next.coef_bank = wdata[8];
      end
      default: shadow_next = shadow;
    endcase
  end

  // Merge a parameter write into the command registers
  always_comb begin
    param_next = param;
    unique case (offset)
      RegCmdApply:     param_next.apply = wdata;
      RegCmdCarrFreq:  param_next.carr_freq = wdata;
      RegCmdCodeFreq:  param_next.code_freq = wdata;
      RegCmdCarrPhase: param_next.carr_phase = wdata;
      RegCmdCodeFrac:  param_next.code_frac = wdata;
      RegCmdCodePos: begin
        param_next.chip_in_ms = wdata[9:0];
        param_next.ms_in_code = wdata[13:10];
      end
      RegCmdCodeStep:  param_next.code_step = wdata[7:0];
      RegCmdOverlay:   param_next.overlay_index = wdata[10:0];
      RegCmdPeriod:    param_next.period_count = wdata;
      RegCmdDump: begin
        param_next.dump_ms      = wdata[4:0];
        param_next.overlay_wipe = wdata[8];
        param_next.stage        = wdata[9];
      end
      default:         param_next = param;
    endcase
  end

  // Decide the response
  always_comb begin
    error        = 1'b0;
    rdata        = '0;
    shadow_write = 1'b0;
    commit_write = 1'b0;
    param_write  = 1'b0;
    issue_write  = 1'b0;
    flags_write  = 1'b0;

    unique case (offset)
      RegSetReplica, RegSetMaskLo, RegSetMaskHi, RegSetTaps, RegSetTaps6, RegSetWeights,
          RegSetTlp: begin
        rdata = setting_word(shadow, offset);
        if (write) begin
          error = slot_committed || !setting_ok;
          shadow_write = !error;
        end
      end
      RegSetCommit: begin
        rdata[0] = slot_committed;
        if (write) begin
          error = slot_committed;
          commit_write = !error && wdata[0];
        end
      end
      RegCmdApply:     rdata = param.apply;
      RegCmdCarrFreq:  rdata = param.carr_freq;
      RegCmdCodeFreq:  rdata = param.code_freq;
      RegCmdCarrPhase: rdata = param.carr_phase;
      RegCmdCodeFrac:  rdata = param.code_frac;
      RegCmdCodePos:   rdata[13:0] = {param.ms_in_code, param.chip_in_ms};
      RegCmdCodeStep:  rdata[7:0] = param.code_step;
      RegCmdOverlay:   rdata[10:0] = param.overlay_index;
      RegCmdPeriod:    rdata = param.period_count;
      RegCmdDump: begin
        rdata[4:0] = param.dump_ms;
        rdata[8]   = param.overlay_wipe;
        rdata[9]   = param.stage;
      end
      RegCmdIssue: begin
        rdata[0] = pending;
        if (write) begin
          error = pending || wdata[1:0] == CMD_NONE || !lead_ok;
          issue_write = !error;
        end
      end
      RegChStatus: begin
        rdata[0]     = ctrl.active;
        rdata[1]     = ctrl.arming;
        rdata[2]     = pending;
        rdata[3]     = slot_update_pending;
        rdata[7:4]   = ctrl.state;
        rdata[9:8]   = ctrl.lock;
        rdata[23:16] = ctrl.cn0;
        rdata[27:24] = ctrl.cmd_seq;
      end
      RegChFlags: begin
        rdata[NumFlags-1:0] = slot_flags;
        flags_write = write;
      end
      RegChCarrFreq: begin
        rdata = ctrl.carr_freq;
      end
      RegChCodeFreq: begin
        rdata = ctrl.code_freq;
      end
      RegMeasPeriod, RegMeasChip, RegMeasCodeFrac, RegMeasCycles, RegMeasCarrFrac,
          RegMeasState: begin
        error = !meas_full_i;
        if (!error) begin
          unique case (offset)
            RegMeasPeriod: rdata = meas_i.period_count;
            RegMeasChip: rdata[ChipWidth-1:0] = meas_i.chip;
            RegMeasCodeFrac: rdata = meas_i.code_frac;
            RegMeasCycles: rdata = meas_i.carr_cycles;
            RegMeasCarrFrac: rdata = meas_i.carr_frac;
            default: begin
              rdata[0]     = meas_i.active;
              rdata[7:4]   = meas_i.state;
              rdata[9:8]   = meas_i.lock;
              rdata[23:16] = meas_i.cn0;
            end
          endcase
        end
      end
      RegActBase + RegSetReplica, RegActBase + RegSetMaskLo, RegActBase + RegSetMaskHi,
          RegActBase + RegSetTaps, RegActBase + RegSetTaps6, RegActBase + RegSetWeights,
          RegActBase + RegSetTlp: begin
        rdata = setting_word(slot_active_set, offset - RegActBase);
      end
      default:         error = 1'b1;
    endcase

    // Parameter registers take any write
    if (write && !error && offset >= RegCmdApply && offset <= RegCmdDump) begin
      param_write = 1'b1;
    end

    // Refuse the missing slots
    if (!slot_ok) begin
      error        = 1'b1;
      rdata        = '0;
      shadow_write = 1'b0;
      commit_write = 1'b0;
      param_write  = 1'b0;
      issue_write  = 1'b0;
      flags_write  = 1'b0;
    end
    if (error || write) begin
      rdata = '0;
    end
  end

  // Answer one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= BusIdle;
      rsp_error_q <= 1'b0;
      rsp_data_q  <= '0;
    end else if (access) begin
      state_q     <= BusRespond;
      rsp_error_q <= error;
      rsp_data_q  <= rdata;
    end else if (state_q == BusRespond) begin
      state_q     <= BusIdle;
      rsp_error_q <= 1'b0;
      rsp_data_q  <= '0;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = state_q == BusRespond;
    reg_rsp_o.error = rsp_error_q;
    reg_rsp_o.rdata = rsp_data_q;
  end

  // Update the host-owned slot state
  // The pipeline clears a commit or a command only while the slot is in flight, when no host
  // write can reach it, so the two never meet. Flags set by hardware win over a clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NumSlots; entry++) begin
        shadow_q[entry]  <= SettingsReset;
        param_q[entry]   <= '0;
        pending_q[entry] <= '0;
        flags_q[entry]   <= '0;
      end
      committed_q <= '0;
    end else begin
      if (access && shadow_write) begin
        shadow_q[slot] <= shadow_next;
      end
      if (access && param_write) begin
        param_q[slot] <= param_next;
      end

      if (commit_clear_i) begin
        committed_q[pipe_slot_i] <= 1'b0;
      end
      if (access && commit_write) begin
        committed_q[slot] <= 1'b1;
      end

      if (cmd_clear_i) begin
        pending_q[pipe_slot_i].kind <= CMD_NONE;
      end
      if (access && issue_write) begin
        pending_q[slot].kind  <= cg_cmd_kind_e'(wdata[1:0]);
        pending_q[slot].param <= param;
      end

      for (int entry = 0; entry < NumSlots; entry++) begin
        flags_q[entry] <= flags_next[entry];
      end
    end
  end

  // Clear and set the channel flags
  always_comb begin
    for (int entry = 0; entry < NumSlots; entry++) begin
      flags_next[entry] = flags_q[entry];
      if (access && flags_write && slot == SlotWidth'(entry)) begin
        flags_next[entry] = flags_next[entry] & ~wdata[NumFlags-1:0];
      end
      if (pipe_slot_i == SlotWidth'(entry)) begin
        flags_next[entry] = flags_next[entry] | flag_set_i;
      end
      if (overrun_i && overrun_slot_i == SlotWidth'(entry)) begin
        flags_next[entry][FlagUpdateOverrun] = 1'b1;
      end
    end
  end

  // Export the state the pipeline reads
  assign shadow_set_o = shadow_q;
  assign cmd_o = pending_q;

  assign committed_o = committed_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold the request until it is answered
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("register request changed before its answer");

  // Answer every request exactly once
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> reg_req_i.valid)
  else $error("register answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |=> !reg_rsp_o.ready)
  else $error("register answer longer than one cycle");

  // Never write a slot in the cycle the pipeline clears it
  assert property (@(posedge clk) disable iff (!rst_n)
                   access && write && slot_ok && (commit_clear_i || cmd_clear_i) |->
                       slot != pipe_slot_i)
  else $error("host write to slot %0d met a pipeline clear", slot);

  // Replace a command only after the pipeline has taken it
  for (genvar entry = 0; entry < NumSlots; entry++) begin : g_cmd_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     pending_q[entry].kind != CMD_NONE &&
                         !(cmd_clear_i && pipe_slot_i == SlotWidth'(entry)) |=> $stable(
        pending_q[entry]
    ))
    else $error("command issued over a pending one in slot %0d", entry);
  end

  // Clear only a pending command or an outstanding commit
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_clear_i |-> pending_q[pipe_slot_i].kind != CMD_NONE)
  else $error("command cleared in slot %0d with none pending", pipe_slot_i);

  assert property (@(posedge clk) disable iff (!rst_n) commit_clear_i |-> committed_q[pipe_slot_i])
  else $error("commit cleared in slot %0d with none outstanding", pipe_slot_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
