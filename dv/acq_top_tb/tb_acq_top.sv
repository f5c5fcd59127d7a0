// Acquisition engine testbench top

module tb_acq_top (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 reg_valid,
    input  logic                                 reg_write,
    input  logic [    cg_pkg::HostAddrWidth-1:0] reg_addr,
    input  logic [                         31:0] reg_wdata,
    output logic                                 reg_ready,
    output logic                                 reg_error,
    output logic [                         31:0] reg_rdata,
    input  logic                                 tap_valid,
    input  logic [                         63:0] tap_index,
    input  logic [                         11:0] tap_i,
    input  logic [                         11:0] tap_q,
    output logic                                 code_rd_valid,
    output logic [        cg_pkg::SlotWidth-1:0] code_rd_slot,
    output logic [    cg_pkg::CodeWordWidth-1:0] code_rd_word,
    output logic [      cg_pkg::EngineWidth-1:0] code_rd_engine,
    input  logic                                 code_rd_ready,
    input  logic                                 code_rsp_valid,
    input  logic [                         31:0] code_rsp_data,
    output logic                                 done_evt,
    output logic                                 capturing,
    output logic                                 snap_gap,
    output logic                                 record_valid,
    input  logic                                 record_ready,
    output logic [                         31:0] record_noise_lo,
    output logic [                          7:0] record_channel,
    input  logic                                 preload_valid,
    input  logic [ cg_acq_pkg::SnapRowWidth-1:0] preload_row,
    input  logic [cg_acq_pkg::SnapWordWidth-1:0] preload_word,
    input  logic                                 hold_valid,
    input  logic [                         63:0] hold_date,
    input  logic [                         17:0] hold_length
);

  cg_pkg::cg_reg_req_t    reg_req;
  cg_pkg::cg_reg_rsp_t    reg_rsp;
  cg_pkg::cg_fe_tap_t     tap;
  cg_pkg::cg_strobe_t     strobe;
  cg_pkg::cg_acq_rd_req_t rd_req;
  cg_pkg::cg_acq_rd_rsp_t rd_rsp;
  cg_acq_pkg::record_t    record;

  // Pack the bench signals
  always_comb begin
    reg_req.valid = reg_valid;
    reg_req.write = reg_write;
    reg_req.addr  = reg_addr;
    reg_req.wdata = reg_wdata;
    tap.valid     = tap_valid;
    tap.index     = tap_index;
    tap.i         = tap_i;
    tap.q         = tap_q;
    strobe        = '0;
    strobe.valid  = tap_valid;
    strobe.index  = tap_index;
    rd_rsp.ready  = code_rd_ready;
    rd_rsp.valid  = code_rsp_valid;
    rd_rsp.data   = code_rsp_data;
  end

  assign reg_ready       = reg_rsp.ready;
  assign reg_error       = reg_rsp.error;
  assign reg_rdata       = reg_rsp.rdata;
  assign capturing       = u_dut.capturing_q;
  assign snap_gap        = u_dut.snap_gap_q;
  assign code_rd_valid   = rd_req.valid;
  assign code_rd_slot    = rd_req.slot;
  assign code_rd_word    = rd_req.word;
  assign record_noise_lo = record.result.noise[31:0];
  assign record_channel  = 8'(record.channel);

  // Preload the snapshot between clock edges
  always @(negedge clk) begin
    if (preload_valid) u_dut.preload_snapshot_row(preload_row, preload_word);
    if (hold_valid) u_dut.hold_preloaded_snapshot(hold_date, hold_length);
  end

  cg_acq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .tap_i         (tap),
      .strobe_i      (strobe),
      .rd_req_o      (rd_req),
      .rd_engine_o   (code_rd_engine),
      .rd_rsp_i      (rd_rsp),
      .done_evt_o    (done_evt),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o      (record)
  );

endmodule
