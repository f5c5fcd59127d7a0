// Lock estimator testbench top

module tb_lock (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         in_valid,
    output logic                                                         in_ready,
    input  logic [ cg_pkg::ChannelWidth-1:0]                             in_channel,
    input  logic                                                         in_restart,
    input  logic [  cg_pkg::DumpMsWidth-1:0]                             in_dump_ms,
    input  logic                                                         in_overlay_wipe,
    input  logic [cg_pkg::MsInCodeWidth-1:0]                             in_ms_in_code,
    input  logic [                      3:0]                             in_exponent,
    input  logic [                     15:0]                             in_prompt_i,
    input  logic [                     15:0]                             in_prompt_q,
    input  logic [                     31:0]                             in_tag,
    input  logic [   cg_pkg::Cn0MsWidth-1:0]                             cfg_cn0_ms,
    input  logic [                      3:0]                             cfg_pli_shift,
    input  logic [                     15:0]                             cfg_pli_thresh,
    input  logic [     cg_pkg::Cn0Width-1:0]                             cfg_cn0_thresh,
    input  logic [  cg_pkg::NumChannels-1:0][cg_pkg::Cn0OffsetWidth-1:0] cfg_cn0_offset,
    output logic                                                         out_valid,
    input  logic                                                         out_ready,
    output logic [ cg_pkg::ChannelWidth-1:0]                             out_channel,
    output logic [                     31:0]                             out_tag,
    output logic [                     15:0]                             out_prompt_i,
    output logic [                     15:0]                             out_prompt_q,
    output logic [cg_pkg::MsInCodeWidth-1:0]                             out_ms_in_code,
    output logic [    cg_pkg::LockWidth-1:0]                             out_lock,
    output logic                                                         out_cn0_valid,
    output logic [     cg_pkg::Cn0Width-1:0]                             out_cn0,
    output logic [                     15:0]                             out_pli
);

  cg_pkg::cg_tlp_result_t  result;
  cg_pkg::cg_lock_result_t lock;
  cg_pkg::cg_lock_cfg_t    cfg;

  // Pack the bench signals
  always_comb begin
    result                 = '0;
    result.channel         = in_channel;
    result.restart         = in_restart;
    result.dump_ms         = in_dump_ms;
    result.overlay_wipe    = in_overlay_wipe;
    result.info.ms_in_code = in_ms_in_code;
    result.exponent        = in_exponent;
    result.prompt_i        = in_prompt_i;
    result.prompt_q        = in_prompt_q;
    result.phase_error     = in_tag;
    cfg.cn0_ms             = cfg_cn0_ms;
    cfg.pli_shift          = cfg_pli_shift;
    cfg.pli_thresh         = cfg_pli_thresh;
    cfg.cn0_thresh         = cfg_cn0_thresh;
    cfg.cn0_offset         = cfg_cn0_offset;
  end

  assign out_channel    = lock.tlp.channel;
  assign out_tag        = lock.tlp.phase_error;
  assign out_prompt_i   = lock.tlp.prompt_i;
  assign out_prompt_q   = lock.tlp.prompt_q;
  assign out_ms_in_code = lock.tlp.info.ms_in_code;
  assign out_lock       = lock.lock;
  assign out_cn0_valid  = lock.cn0_valid;
  assign out_cn0        = lock.cn0;
  assign out_pli        = lock.pli;

  cg_lock_est u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_i      (result),
      .result_valid_i(in_valid),
      .result_ready_o(in_ready),
      .lock_o        (lock),
      .lock_valid_o  (out_valid),
      .lock_ready_i  (out_ready),
      .cfg_i         (cfg)
  );

endmodule
