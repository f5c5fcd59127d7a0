// Tracking-loop processor testbench wrapper

module tb_tlp
  import cg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dump stream
    input logic dump_valid,
    output logic dump_ready,
    input logic [ChannelWidth-1:0] dump_channel,
    input logic [SampleWidth-1:0] dump_sample,
    input logic [31:0] dump_period_count,
    input logic [MsInCodeWidth-1:0] dump_ms_in_code,
    input logic [OverlayIndexWidth-1:0] dump_overlay_index,
    input logic [31:0] dump_carr_freq,
    input logic [31:0] dump_code_freq,
    input logic [1:0] dump_pilot_sel,
    input logic dump_b6_blank,
    input logic dump_b6_invert,
    input logic [MsInCodeWidth-1:0] dump_code_ms,
    input logic [OverlayLenWidth-1:0] dump_overlay_len,
    input logic [MaskLen-1:0] dump_mask,
    input logic [6*TapOffsetWidth-1:0] dump_offsets,
    input logic [WeightWidth-1:0] dump_rho,
    input logic [WeightWidth-1:0] dump_beta,
    input logic [TlpModeWidth-1:0] dump_tlp_mode,
    input logic dump_coef_bank,
    input logic [DumpMsWidth-1:0] dump_dump_ms,
    input logic dump_overlay_wipe,
    input logic dump_saturated,
    input logic dump_restart,
    input logic [CmdSeqWidth-1:0] dump_cmd_seq,
    input logic [StateWidth-1:0] dump_state,
    input logic dump_overlay_bit,
    input logic [NumTaps*AccWidth-1:0] dump_acc_i,
    input logic [NumTaps*AccWidth-1:0] dump_acc_q,

    // Result stream
    output logic result_valid,
    input logic result_ready,
    output logic [ChannelWidth-1:0] result_channel,
    output logic [SampleWidth-1:0] result_sample,
    output logic [CmdSeqWidth-1:0] result_cmd_seq,
    output logic result_restart,
    output logic result_closed_loop,
    output logic [3:0] result_exponent,
    output logic [15:0] result_prompt_i,
    output logic [15:0] result_prompt_q,
    output logic [31:0] result_phase_error,
    output logic [31:0] result_freq_error,
    output logic [17:0] result_code_error,
    output logic [31:0] result_carr_freq,
    output logic [31:0] result_code_freq,
    output logic [31:0] result_carr_step,
    output logic [DumpMsWidth-1:0] result_dump_ms,
    output logic result_overlay_wipe,
    output logic [StateWidth-1:0] result_info_state,
    output logic [MsInCodeWidth-1:0] result_info_ms_in_code,
    output logic [OverlayIndexWidth-1:0] result_info_overlay_index,
    output logic result_info_overlay_bit,
    output logic [MsInCodeWidth-1:0] result_info_code_ms,
    output logic [OverlayLenWidth-1:0] result_info_overlay_len,
    output logic [TapOffsetWidth-1:0] result_info_off_ve,
    output logic [TapOffsetWidth-1:0] result_info_off_vl,
    output logic result_info_saturated,
    output logic [95:0] result_info_rails,

    // Register bus
    input logic reg_valid,
    input logic reg_write,
    input logic [HostAddrWidth-1:0] reg_addr,
    input logic [HostDataWidth-1:0] reg_wdata,
    output logic reg_ready,
    output logic reg_error,
    output logic [HostDataWidth-1:0] reg_rdata,

    // Coefficient banks held by the channels, bit 2c + b for bank b of channel c
    input logic [2*NumChannels-1:0] coef_hold
);

  cg_dump_t dump;
  cg_tlp_result_t result;
  cg_reg_req_t reg_req;
  cg_reg_rsp_t reg_rsp;

  // Pack the dump
  always_comb begin
    dump = '0;
    dump.channel = dump_channel;
    dump.sample = dump_sample;
    dump.period_count = dump_period_count;
    dump.ms_in_code = dump_ms_in_code;
    dump.overlay_index = dump_overlay_index;
    dump.carr_freq = dump_carr_freq;
    dump.code_freq = dump_code_freq;
    dump.settings.pilot_sel = dump_pilot_sel;
    dump.settings.b6_blank = dump_b6_blank;
    dump.settings.b6_invert = dump_b6_invert;
    dump.settings.code_ms = dump_code_ms;
    dump.settings.overlay_len = dump_overlay_len;
    dump.settings.mask = dump_mask;
    dump.settings.off_ve = dump_offsets[0*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.off_e = dump_offsets[1*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.off_l = dump_offsets[2*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.off_vl = dump_offsets[3*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.off_e6 = dump_offsets[4*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.off_l6 = dump_offsets[5*TapOffsetWidth+:TapOffsetWidth];
    dump.settings.rho = dump_rho;
    dump.settings.beta = dump_beta;
    dump.settings.tlp_mode = dump_tlp_mode;
    dump.settings.coef_bank = dump_coef_bank;
    dump.dump_ms = dump_dump_ms;
    dump.overlay_wipe = dump_overlay_wipe;
    dump.saturated = dump_saturated;
    dump.restart = dump_restart;
    dump.cmd_seq = dump_cmd_seq;
    dump.state = dump_state;
    dump.overlay_bit = dump_overlay_bit;
    for (int t = 0; t < NumTaps; t++) begin
      dump.acc[t].i = dump_acc_i[t*AccWidth+:AccWidth];
      dump.acc[t].q = dump_acc_q[t*AccWidth+:AccWidth];
    end
  end

  // Pack the register request
  always_comb begin
    reg_req = '0;
    reg_req.valid = reg_valid;
    reg_req.write = reg_write;
    reg_req.addr = reg_addr;
    reg_req.wdata = reg_wdata;
  end

  // Emit each dump in the first cycle it is offered, and hand it over from the next
  // The engines emit a dump long before the TLP can take it, so the coefficient unit may check
  // that every bank it reads is held.
  logic offered_q;
  logic tlp_valid;
  logic tlp_ready;
  cg_coef_uses_t coef_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= dump_valid && !dump_ready;
    end
  end

  assign tlp_valid  = dump_valid && offered_q;
  assign dump_ready = tlp_ready && offered_q;

  always_comb begin
    coef_use = '0;
    coef_use[dump_channel/ChannelWidth'(NumSlots)].valid = dump_valid && !offered_q;
    coef_use[dump_channel/ChannelWidth'(NumSlots)].channel = dump_channel;
    coef_use[dump_channel/ChannelWidth'(NumSlots)].coef_bank = dump_coef_bank;
  end

  cg_tlp u_tlp (
      .clk(clk),
      .rst_n(rst_n),
      .dump_i(dump),
      .dump_valid_i(tlp_valid),
      .dump_ready_o(tlp_ready),
      .result_o(result),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .coef_hold_i(coef_hold),
      .coef_use_i(coef_use)
  );

  // Unpack the result
  assign result_channel = result.channel;
  assign result_sample = result.sample;
  assign result_cmd_seq = result.cmd_seq;
  assign result_restart = result.restart;
  assign result_closed_loop = result.closed_loop;
  assign result_exponent = result.exponent;
  assign result_prompt_i = result.prompt_i;
  assign result_prompt_q = result.prompt_q;
  assign result_phase_error = result.phase_error;
  assign result_freq_error = result.freq_error;
  assign result_code_error = result.code_error;
  assign result_carr_freq = result.carr_freq;
  assign result_code_freq = result.code_freq;
  assign result_carr_step = result.carr_step;
  assign result_dump_ms = result.dump_ms;
  assign result_overlay_wipe = result.overlay_wipe;
  assign result_info_state = result.info.state;
  assign result_info_ms_in_code = result.info.ms_in_code;
  assign result_info_overlay_index = result.info.overlay_index;
  assign result_info_overlay_bit = result.info.overlay_bit;
  assign result_info_code_ms = result.info.code_ms;
  assign result_info_overlay_len = result.info.overlay_len;
  assign result_info_off_ve = result.info.off_ve;
  assign result_info_off_vl = result.info.off_vl;
  assign result_info_saturated = result.info.saturated;
  assign result_info_rails = {
    result.info.vl_q,
    result.info.vl_i,
    result.info.p_q,
    result.info.p_i,
    result.info.ve_q,
    result.info.ve_i
  };

  // Unpack the register response
  assign reg_ready = reg_rsp.ready;
  assign reg_error = reg_rsp.error;
  assign reg_rdata = reg_rsp.rdata;

endmodule
