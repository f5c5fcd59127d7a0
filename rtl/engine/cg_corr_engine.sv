// Correlator engine

module cg_corr_engine #(
    parameter int unsigned EngineIndex = 0,
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    parameter type dump_t = cg_pkg::cg_dump_t,
    parameter type update_t = cg_pkg::cg_update_t,
    parameter type refill_req_t = cg_pkg::cg_refill_req_t,
    parameter type refill_rsp_t = cg_pkg::cg_refill_rsp_t,
    parameter type coef_use_t = cg_pkg::cg_coef_use_t
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  cg_pkg::cg_strobe_t                                                   strobe_i,
    input  reg_req_t                                                             reg_req_i,
    output reg_rsp_t                                                             reg_rsp_o,
    input  update_t                                                              update_i,
    input  logic                                                                 update_valid_i,
    output logic                                                                 update_ready_o,
    output dump_t                                                                dump_o,
    output logic                                                                 dump_valid_o,
    input  logic                                                                 dump_ready_i,
    output refill_req_t                                                          refill_req_o,
    input  refill_rsp_t                                                          refill_rsp_i,
    input  logic                                                                 meas_bank_i,
    input  logic                                                                 meas_full_i,
    input  logic                                                                 meas_rd_valid_i,
    input  logic               [cg_pkg::SlotWidth-1:0]                           meas_rd_slot_i,
    output cg_pkg::cg_meas_t                                                     meas_rd_data_o,
    output logic                                                                 dump_overrun_o,
    output logic                                                                 late_update_o,
    output logic                                                                 update_overrun_o,
    output coef_use_t                                                            coef_use_o,
    output logic               [ cg_pkg::NumSlots-1:0][cg_pkg::NumCoefBanks-1:0] coef_hold_o
);

  import cg_pkg::*;
  import cg_engine_pkg::*;

  localparam logic [ChannelWidth-1:0] FirstChannel = ChannelWidth'(EngineIndex * NumSlots);

  // Host-owned slot state
  cg_settings_t [NumSlots-1:0] shadow_set;
  logic [NumSlots-1:0] committed;
  cg_cmd_t [NumSlots-1:0] cmd;
  logic commit_clear;
  logic cmd_clear;
  logic [NumFlags-1:0] flag_set;
  logic [SlotWidth-1:0] pipe_slot;
  logic [NumSlots-1:0] read_select;
  cg_settings_t read_shadow_set;
  cg_cmd_t read_cmd;
  update_t read_update;
  logic read_committed;
  logic read_saturated;
  logic read_update_pending;

  // Pending loop updates
  update_t [NumSlots-1:0] update_pending;
  logic [NumSlots-1:0] update_pending_valid;
  logic update_clear;
  logic [SlotWidth-1:0] update_clear_slot;
  logic update_overrun;
  logic [SlotWidth-1:0] update_overrun_slot;

  // Pipeline state seen by the registers
  cg_ctrl_t [NumSlots-1:0] ctrl;
  cg_settings_t [NumSlots-1:0] active_set;
  logic [NumSlots-1:0] busy;
  logic [ApplyWidth-1:0] last_index;

  // Replica
  cg_rep_req_t rep_req;
  cg_rep_rsp_t rep_rsp;

  // Dump path
  logic claim_valid;
  logic [SlotWidth-1:0] claim_slot;
  logic claim_ok;
  logic meta_valid;
  logic [SlotWidth-1:0] meta_slot;
  cg_dump_meta_t meta;
  logic head_valid;
  logic [SlotWidth-1:0] head_slot;
  logic [NumSlots-1:0] head_select;
  cg_dump_meta_t head_meta;
  cg_acc_t [NumTaps-1:0] head_acc;

  // Measurement latches
  logic meas_write;
  logic meas_write_bank;
  logic [SlotWidth-1:0] meas_write_slot;
  cg_meas_t meas_write_data;
  logic [SlotWidth-1:0] meas_host_slot;
  logic [SlotWidth-1:0] meas_read_slot;
  cg_meas_t meas_read_data;
  cg_meas_t meas_rd_data_q;

  // Accumulators
  logic acc_valid;
  logic [NumSlots-1:0] acc_select;
  logic acc_run;
  logic acc_clear;
  logic acc_keep;
  cg_wipe_t [NumTaps-1:0] acc_add;
  logic [SlotWidth-1:0] acc_slot;
  logic [NumSlots-1:0] saturated;
  logic [NumSlots-1:0] saturated_pilot;
  logic [NumSlots-1:0] saturated_boc6;

  cg_engine_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .busy_i          (busy),
      .last_index_i    (last_index),
      .ctrl_i          (ctrl),
      .active_set_i    (active_set),
      .update_pending_i(update_pending_valid),
      .meas_full_i     (meas_full_i),
      .meas_port_busy_i(meas_rd_valid_i),
      .meas_slot_o     (meas_host_slot),
      .meas_i          (meas_read_data),
      .commit_clear_i  (commit_clear),
      .cmd_clear_i     (cmd_clear),
      .flag_set_i      (flag_set),
      .pipe_slot_i     (pipe_slot),
      .overrun_i       (update_overrun),
      .overrun_slot_i  (update_overrun_slot),
      .shadow_set_o    (shadow_set),
      .committed_o     (committed),
      .cmd_o           (cmd)
  );

  cg_engine_update #(
      .EngineIndex(EngineIndex),
      .update_t   (update_t)
  ) u_update (
      .clk           (clk),
      .rst_n         (rst_n),
      .update_i      (update_i),
      .update_valid_i(update_valid_i),
      .update_ready_o(update_ready_o),
      .clear_i       (update_clear),
      .clear_slot_i  (update_clear_slot),
      .pending_o     (update_pending),
      .valid_o       (update_pending_valid),
      .overrun_o     (update_overrun),
      .overrun_slot_o(update_overrun_slot)
  );

  assign update_overrun_o = update_overrun;

  cg_engine_pipe #(
      .update_t (update_t),
      .rep_req_t(cg_rep_req_t),
      .rep_rsp_t(cg_rep_rsp_t)
  ) u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .strobe_i        (strobe_i),
      .read_select_o   (read_select),
      .shadow_set_i    (read_shadow_set),
      .committed_i     (read_committed),
      .cmd_i           (read_cmd),
      .commit_clear_o  (commit_clear),
      .cmd_clear_o     (cmd_clear),
      .flag_set_o      (flag_set),
      .host_slot_o     (pipe_slot),
      .update_i        (read_update),
      .update_pending_i(read_update_pending),
      .update_clear_o  (update_clear),
      .update_slot_o   (update_clear_slot),
      .ctrl_o          (ctrl),
      .active_set_o    (active_set),
      .busy_o          (busy),
      .last_index_o    (last_index),
      .rep_req_o       (rep_req),
      .rep_rsp_i       (rep_rsp),
      .claim_valid_o   (claim_valid),
      .claim_slot_o    (claim_slot),
      .claim_ok_i      (claim_ok),
      .meta_valid_o    (meta_valid),
      .meta_slot_o     (meta_slot),
      .meta_o          (meta),
      .meas_write_o    (meas_write),
      .meas_bank_o     (meas_write_bank),
      .meas_slot_o     (meas_write_slot),
      .meas_o          (meas_write_data),
      .acc_valid_o     (acc_valid),
      .acc_slot_o      (acc_slot),
      .acc_select_o    (acc_select),
      .acc_run_o       (acc_run),
      .acc_clear_o     (acc_clear),
      .acc_keep_o      (acc_keep),
      .acc_add_o       (acc_add),
      .saturated_i     (read_saturated),
      .dump_overrun_o  (dump_overrun_o),
      .late_update_o   (late_update_o)
  );

  // Read the host-owned rows of the slot in the pipeline
  // The selects sit here rather than in the pipeline, so only the selected row crosses into it.
  cg_engine_pick #(
      .item_t(cg_settings_t)
  ) u_shadow_set_pick (
      .items_i (shadow_set),
      .select_i(read_select),
      .item_o  (read_shadow_set)
  );

  cg_engine_pick #(
      .item_t(cg_cmd_t)
  ) u_cmd_pick (
      .items_i (cmd),
      .select_i(read_select),
      .item_o  (read_cmd)
  );

  cg_engine_pick #(
      .item_t(update_t)
  ) u_update_pick (
      .items_i (update_pending),
      .select_i(read_select),
      .item_o  (read_update)
  );

  assign read_committed = |(committed & read_select);
  assign read_saturated = |(saturated & read_select);
  assign read_update_pending = |(update_pending_valid & read_select);

  cg_replica #(
      .req_t       (cg_rep_req_t),
      .rsp_t       (cg_rep_rsp_t),
      .refill_req_t(refill_req_t),
      .refill_rsp_t(refill_rsp_t)
  ) u_replica (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (rep_req),
      .rsp_o       (rep_rsp),
      .refill_req_o(refill_req_o),
      .refill_rsp_i(refill_rsp_i)
  );

  // Accumulate in two layout parts
  cg_engine_acc_pilot u_acc_pilot (
      .clk          (clk),
      .rst_n        (rst_n),
      .select_i     (acc_select),
      .run_i        (acc_run),
      .clear_i      (acc_clear),
      .keep_i       (acc_keep),
      .add_i        (acc_add[PilotTaps-1:0]),
      .saturated_o  (saturated_pilot),
      .read_select_i(head_select),
      .dump_o       (head_acc[PilotTaps-1:0])
  );

  cg_engine_acc_boc6 u_acc_boc6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .select_i     (acc_select),
      .run_i        (acc_run),
      .clear_i      (acc_clear),
      .keep_i       (acc_keep),
      .add_i        (acc_add[NumTaps-1:PilotTaps]),
      .saturated_o  (saturated_boc6),
      .read_select_i(head_select),
      .dump_o       (head_acc[NumTaps-1:PilotTaps])
  );

  assign saturated = saturated_pilot | saturated_boc6;

  cg_engine_dump_buf u_dump_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim_valid_i(claim_valid),
      .claim_slot_i (claim_slot),
      .claim_ok_o   (claim_ok),
      .meta_valid_i (meta_valid),
      .meta_slot_i  (meta_slot),
      .meta_i       (meta),
      .push_valid_i (acc_valid && acc_keep),
      .push_slot_i  (acc_slot),
      .head_valid_o (head_valid),
      .head_slot_o  (head_slot),
      .head_meta_o  (head_meta),
      .pop_i        (dump_ready_i)
  );

  assign head_select = slot_select(head_slot);

  // Report the coefficient banks in use
  // The fields of a kept dump carry the set it was integrated with, and they are written in the
  // cycle that copies a new set, so the bank left behind is never free in between.
  always_comb begin
    coef_use_o           = '0;
    coef_use_o.valid     = meta_valid;
    coef_use_o.channel   = FirstChannel + ChannelWidth'(meta_slot);
    coef_use_o.coef_bank = meta.settings.coef_bank;
    for (int slot = 0; slot < NumSlots; slot++) begin
      coef_hold_o[slot] = '0;
      if (ctrl[slot].active || ctrl[slot].arming) begin
        coef_hold_o[slot][active_set[slot].coef_bank] = 1'b1;
      end
    end
  end

  cg_engine_meas u_meas (
      .clk         (clk),
      .write_i     (meas_write),
      .write_bank_i(meas_write_bank),
      .write_slot_i(meas_write_slot),
      .write_data_i(meas_write_data),
      .read_bank_i (meas_bank_i),
      .read_slot_i (meas_read_slot),
      .read_data_o (meas_read_data)
  );

  // Share the latch read port with the record writer
  // The writer reads first, and a host MEAS_* access waits in the register block for that cycle.
  assign meas_read_slot = meas_rd_valid_i ? meas_rd_slot_i : meas_host_slot;

  always_ff @(posedge clk) begin
    if (meas_rd_valid_i) begin
      meas_rd_data_q <= meas_read_data;
    end
  end

  assign meas_rd_data_o = meas_rd_data_q;

  // Assemble the dump record at the head of the buffer
  always_comb begin
    dump_o               = '0;
    dump_o.channel       = FirstChannel + ChannelWidth'(head_slot);
    dump_o.sample        = head_meta.sample;
    dump_o.period_count  = head_meta.period_count;
    dump_o.ms_in_code    = head_meta.ms_in_code;
    dump_o.overlay_index = head_meta.overlay_index;
    dump_o.carr_freq     = head_meta.carr_freq;
    dump_o.code_freq     = head_meta.code_freq;
    dump_o.settings      = head_meta.settings;
    dump_o.dump_ms       = head_meta.dump_ms;
    dump_o.overlay_wipe  = head_meta.overlay_wipe;
    dump_o.saturated     = head_meta.saturated;
    dump_o.restart       = head_meta.restart;
    dump_o.cmd_seq       = head_meta.cmd_seq;
    dump_o.state         = head_meta.state;
    dump_o.overlay_bit   = head_meta.overlay_bit;
    dump_o.acc           = head_acc;
  end

  assign dump_valid_o = head_valid;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold the dump and its record until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(
      dump_o
  ))
  else $error("dump withdrawn or changed before it was taken");

  // Raise an update overrun only after an arrival
  assert property (@(posedge clk) disable iff (!rst_n) update_overrun_o |-> $past(update_valid_i))
  else $error("update overrun without an update");

  // Arm only with a pending handoff
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_arming_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctrl[slot].arming |-> cmd[slot].kind == CMD_HANDOFF)
    else $error("slot %0d arming without a pending handoff", slot);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
