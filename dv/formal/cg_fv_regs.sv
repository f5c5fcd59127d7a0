// Host command refusal harness

module cg_fv_regs #(
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int ApplyWidth = cg_pkg::ApplyWidth,
    localparam int NumFlags = cg_engine_pkg::NumFlags
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_i,
    input logic                    write_i,
    input logic                    issue_i,
    input logic [             3:0] host_slot_i,
    input logic [             7:0] offset_i,
    input logic [            31:0] wdata_i,
    input logic [  NumSlots-1:0] busy_i,
    input logic [ApplyWidth-1:0] last_index_i,
    input logic                    cmd_clear_i,
    input logic                    commit_clear_i,
    input logic [ SlotWidth-1:0] pipe_slot_i,
    input logic [  NumFlags-1:0] flag_set_i
);

  import cg_pkg::*;
  import cg_engine_pkg::*;

  cg_reg_req_t req;
  cg_reg_req_t req_q;
  logic held_q;
  cg_reg_rsp_t rsp;
  cg_cmd_t [NumSlots-1:0] cmd;
  logic [NumSlots-1:0] committed;
  logic pipe_busy;
  logic cmd_clear;
  logic commit_clear;
  logic [3:0] slot;
  logic slot_ok;
  logic issue_write;
  logic pending_q;
  cg_cmd_t cmd_q;
  logic refused;
  logic taken;

  // Issue requests and hold each one until it is answered
  always_comb begin
    if (held_q) begin
      req = req_q;
    end else begin
      req       = '0;
      req.valid = start_i;
      req.write = write_i;
      req.addr  = HostAddrWidth'({host_slot_i, issue_i ? RegCmdIssue : offset_i});
      req.wdata = wdata_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      req_q  <= '0;
    end else begin
      held_q <= req.valid && !rsp.ready;
      req_q  <= req;
    end
  end

  // Clear a command or a commit only in a busy slot that holds one
  assign pipe_busy = pipe_slot_i < SlotWidth'(NumSlots) && busy_i[pipe_slot_i];
  assign cmd_clear = cmd_clear_i && pipe_busy && cmd[pipe_slot_i].kind != CMD_NONE;
  assign commit_clear = commit_clear_i && pipe_busy && committed[pipe_slot_i];

  // Leave the measurement port and the unused outputs open
  // verilator lint_off PINCONNECTEMPTY
  cg_engine_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .busy_i          (busy_i),
      .last_index_i    (last_index_i),
      .ctrl_i          ('0),
      .active_set_i    ('0),
      .update_pending_i('0),
      .meas_full_i     (1'b0),
      .meas_port_busy_i(1'b0),
      .meas_slot_o     (),
      .meas_i          ('0),
      .commit_clear_i  (commit_clear),
      .cmd_clear_i     (cmd_clear),
      .flag_set_i      (flag_set_i),
      .pipe_slot_i     (pipe_slot_i),
      .overrun_i       (1'b0),
      .overrun_slot_i  ('0),
      .shadow_set_o    (),
      .committed_o     (committed),
      .cmd_o           (cmd)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Remember the slot's command in the cycle before the answer
  assign slot = req.addr[11:8];
  assign slot_ok = slot < 4'(NumSlots);
  assign issue_write = req.valid && req.write && req.addr[7:0] == RegCmdIssue && slot_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      cmd_q     <= '0;
    end else begin
      pending_q <= slot_ok && cmd[SlotWidth'(slot)].kind != CMD_NONE;
      cmd_q     <= slot_ok ? cmd[SlotWidth'(slot)] : '0;
    end
  end

  // Refuse a second command and keep the first
  assign refused = rsp.error && cmd[SlotWidth'(slot)] == cmd_q;
  assign taken = rsp.error || cmd[SlotWidth'(slot)].kind == cg_cmd_kind_e'(req.wdata[1:0]);

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);

  assert property (@(posedge clk) !rst_n || !(rsp.ready && issue_write && pending_q) || refused);
  assert property (@(posedge clk) !rst_n || !(rsp.ready && issue_write && !pending_q) || taken);
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp.ready && issue_write && pending_q |-> refused)
  else $error("second command to slot %0d not refused", slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp.ready && issue_write && !pending_q |-> taken)
  else $error("command to idle slot %0d neither refused nor taken", slot);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
