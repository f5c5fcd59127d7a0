// Register block answer as the host interface samples it

module cg_engine_regs_answer #(
    parameter int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int NumFlags = cg_engine_pkg::NumFlags,
    localparam int ApplyWidth = cg_pkg::ApplyWidth
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  cg_pkg::cg_reg_req_t                      reg_req_i,
    output logic                                     ready_o,
    output logic                                     error_o,
    output logic                    [          31:0] rdata_o,
    input  logic                    [  NumSlots-1:0] busy_i,
    input  logic                    [ApplyWidth-1:0] last_index_i,
    input  cg_engine_pkg::cg_ctrl_t [  NumSlots-1:0] ctrl_i,
    input  cg_pkg::cg_settings_t    [  NumSlots-1:0] active_set_i,
    input  logic                    [  NumSlots-1:0] update_pending_i,
    input  logic                                     meas_full_i,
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

  cg_pkg::cg_reg_rsp_t answer;

  cg_engine_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (answer),
      .busy_i          (busy_i),
      .last_index_i    (last_index_i),
      .ctrl_i          (ctrl_i),
      .active_set_i    (active_set_i),
      .update_pending_i(update_pending_i),
      .meas_full_i     (meas_full_i),
      .meas_slot_o     (meas_slot_o),
      .meas_i          (meas_i),
      .commit_clear_i  (commit_clear_i),
      .cmd_clear_i     (cmd_clear_i),
      .flag_set_i      (flag_set_i),
      .pipe_slot_i     (pipe_slot_i),
      .overrun_i       (overrun_i),
      .overrun_slot_i  (overrun_slot_i),
      .shadow_set_o    (shadow_set_o),
      .committed_o     (committed_o),
      .cmd_o           (cmd_o)
  );

  // Pass the error flag only with ready, as the host interface reads it
  assign ready_o = answer.ready;
  assign error_o = answer.ready & answer.error;
  assign rdata_o = answer.rdata;

endmodule
