// Engine unit testbench wrapper

module tb_engine
  import cg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample strobe
    input logic strobe_valid,
    input logic [SampleWidth-1:0] strobe_index,
    input logic strobe_epoch,
    input logic strobe_epoch_bank,
    input logic [SampleBits-1:0] strobe_i,
    input logic [SampleBits-1:0] strobe_q,

    // Register bus
    input logic reg_valid,
    input logic reg_write,
    input logic [HostAddrWidth-1:0] reg_addr,
    input logic [HostDataWidth-1:0] reg_wdata,
    output logic reg_ready,
    output logic reg_error,
    output logic [HostDataWidth-1:0] reg_rdata,

    // Loop update
    input logic update_valid,
    output logic update_ready,
    input logic [ChannelWidth-1:0] update_channel,
    input logic [ApplyWidth-1:0] update_apply,
    input logic [CmdSeqWidth-1:0] update_cmd_seq,
    input logic [31:0] update_carr_freq,
    input logic [31:0] update_code_freq,
    input logic [TapOffsetWidth-1:0] update_code_step,
    input logic [31:0] update_carr_step,
    input logic [OverlayIndexWidth-1:0] update_overlay_step,
    input logic [DumpMsWidth-1:0] update_dump_ms,
    input logic update_overlay_wipe,
    input logic [StateWidth-1:0] update_state,
    input logic [LockWidth-1:0] update_lock,
    input logic [Cn0Width-1:0] update_cn0,

    // Dump stream
    output logic dump_valid,
    input logic dump_ready,
    output logic [ChannelWidth-1:0] dump_channel,
    output logic [SampleWidth-1:0] dump_sample,
    output logic [31:0] dump_period_count,
    output logic [MsInCodeWidth-1:0] dump_ms_in_code,
    output logic [OverlayIndexWidth-1:0] dump_overlay_index,
    output logic [31:0] dump_carr_freq,
    output logic [31:0] dump_code_freq,
    output logic [1:0] dump_pilot_sel,
    output logic dump_b6_blank,
    output logic dump_b6_invert,
    output logic [MsInCodeWidth-1:0] dump_code_ms,
    output logic [OverlayLenWidth-1:0] dump_overlay_len,
    output logic [MaskLen-1:0] dump_mask,
    output logic [6*TapOffsetWidth-1:0] dump_offsets,
    output logic [WeightWidth-1:0] dump_rho,
    output logic [WeightWidth-1:0] dump_beta,
    output logic [TlpModeWidth-1:0] dump_tlp_mode,
    output logic dump_coef_bank,
    output logic [DumpMsWidth-1:0] dump_dump_ms,
    output logic dump_overlay_wipe,
    output logic dump_saturated,
    output logic dump_restart,
    output logic [CmdSeqWidth-1:0] dump_cmd_seq,
    output logic [StateWidth-1:0] dump_state,
    output logic dump_overlay_bit,
    output logic [NumTaps*AccWidth-1:0] dump_acc_i,
    output logic [NumTaps*AccWidth-1:0] dump_acc_q,

    // Acquisition read port
    input logic acq_valid,
    input logic [SlotWidth-1:0] acq_slot,
    input logic [CodeWordWidth-1:0] acq_word,
    output logic acq_ready,
    output logic acq_rsp_valid,
    output logic [31:0] acq_rdata,

    // Measurement banks
    input logic meas_bank,
    input logic meas_full,

    // Event pulses
    output logic dump_overrun_evt,
    output logic late_update_evt,
    output logic update_overrun_evt
);

  localparam int EngineIndex = 1;
  localparam logic [3:0] EngineBlock = 4'h1;
  localparam logic [3:0] CodeMemBlock = 4'(8 + EngineIndex);

  cg_strobe_t strobe;
  cg_reg_req_t reg_req;
  cg_reg_req_t engine_req;
  cg_reg_req_t code_mem_req;
  cg_reg_rsp_t engine_rsp;
  cg_reg_rsp_t code_mem_rsp;
  cg_update_t update;
  cg_dump_t dump;
  cg_refill_req_t refill_req;
  cg_refill_rsp_t refill_rsp;
  cg_acq_rd_req_t acq_req;
  cg_acq_rd_rsp_t acq_rsp;

  // Pack inputs
  assign strobe.valid = strobe_valid;
  assign strobe.index = strobe_index;
  assign strobe.epoch = strobe_epoch;
  assign strobe.epoch_bank = strobe_epoch_bank;
  assign strobe.i = strobe_i;
  assign strobe.q = strobe_q;

  assign reg_req.valid = reg_valid;
  assign reg_req.write = reg_write;
  assign reg_req.addr = reg_addr;
  assign reg_req.wdata = reg_wdata;

  assign update.channel = update_channel;
  assign update.apply = update_apply;
  assign update.cmd_seq = update_cmd_seq;
  assign update.carr_freq = update_carr_freq;
  assign update.code_freq = update_code_freq;
  assign update.code_step = update_code_step;
  assign update.carr_step = update_carr_step;
  assign update.overlay_step = update_overlay_step;
  assign update.dump_ms = update_dump_ms;
  assign update.overlay_wipe = update_overlay_wipe;
  assign update.state = update_state;
  assign update.lock = update_lock;
  assign update.cn0 = update_cn0;

  assign acq_req.valid = acq_valid;
  assign acq_req.slot = acq_slot;
  assign acq_req.word = acq_word;

  // Decode the register bus by block
  always_comb begin
    engine_req = reg_req;
    code_mem_req = reg_req;
    engine_req.valid = reg_req.valid && (reg_req.addr[19:16] == EngineBlock);
    code_mem_req.valid = reg_req.valid && (reg_req.addr[19:16] == CodeMemBlock);
  end

  assign reg_ready = engine_rsp.ready | code_mem_rsp.ready;
  assign reg_error = engine_rsp.ready ? engine_rsp.error : code_mem_rsp.error;
  assign reg_rdata = engine_rsp.ready ? engine_rsp.rdata : code_mem_rsp.rdata;

  // The record writer's latch port is idle in this bench
  // verilator lint_off UNUSEDSIGNAL
  cg_meas_t meas_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  // Units under test
  cg_corr_engine #(
      .EngineIndex(EngineIndex)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .strobe_i(strobe),
      .reg_req_i(engine_req),
      .reg_rsp_o(engine_rsp),
      .update_i(update),
      .update_valid_i(update_valid),
      .update_ready_o(update_ready),
      .dump_o(dump),
      .dump_valid_o(dump_valid),
      .dump_ready_i(dump_ready),
      .refill_req_o(refill_req),
      .refill_rsp_i(refill_rsp),
      .meas_bank_i(meas_bank),
      .meas_full_i(meas_full),
      .meas_rd_valid_i(1'b0),
      .meas_rd_slot_i('0),
      .meas_rd_data_o(meas_rd_data),
      .dump_overrun_o(dump_overrun_evt),
      .late_update_o(late_update_evt),
      .update_overrun_o(update_overrun_evt)
  );

  cg_code_mem #(
      .EngineIndex(EngineIndex)
  ) u_code_mem (
      .clk(clk),
      .rst_n(rst_n),
      .refill_req_i(refill_req),
      .refill_rsp_o(refill_rsp),
      .acq_req_i(acq_req),
      .acq_rsp_o(acq_rsp),
      .reg_req_i(code_mem_req),
      .reg_rsp_o(code_mem_rsp)
  );

  // Acquisition response
  assign acq_ready = acq_rsp.ready;
  assign acq_rsp_valid = acq_rsp.valid;
  assign acq_rdata = acq_rsp.data;

  // Flatten the dump record
  assign dump_channel = dump.channel;
  assign dump_sample = dump.sample;
  assign dump_period_count = dump.period_count;
  assign dump_ms_in_code = dump.ms_in_code;
  assign dump_overlay_index = dump.overlay_index;
  assign dump_carr_freq = dump.carr_freq;
  assign dump_code_freq = dump.code_freq;
  assign dump_pilot_sel = dump.settings.pilot_sel;
  assign dump_b6_blank = dump.settings.b6_blank;
  assign dump_b6_invert = dump.settings.b6_invert;
  assign dump_code_ms = dump.settings.code_ms;
  assign dump_overlay_len = dump.settings.overlay_len;
  assign dump_mask = dump.settings.mask;
  assign dump_offsets = {
    dump.settings.off_l6,
    dump.settings.off_e6,
    dump.settings.off_vl,
    dump.settings.off_l,
    dump.settings.off_e,
    dump.settings.off_ve
  };
  assign dump_rho = dump.settings.rho;
  assign dump_beta = dump.settings.beta;
  assign dump_tlp_mode = dump.settings.tlp_mode;
  assign dump_coef_bank = dump.settings.coef_bank;
  assign dump_dump_ms = dump.dump_ms;
  assign dump_overlay_wipe = dump.overlay_wipe;
  assign dump_saturated = dump.saturated;
  assign dump_restart = dump.restart;
  assign dump_cmd_seq = dump.cmd_seq;
  assign dump_state = dump.state;
  assign dump_overlay_bit = dump.overlay_bit;

  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_acc
    assign dump_acc_i[tap*AccWidth+:AccWidth] = dump.acc[tap].i;
    assign dump_acc_q[tap*AccWidth+:AccWidth] = dump.acc[tap].q;
  end

  // Register bus handshake
  property p_reg_ready_needs_valid;
    @(posedge clk) disable iff (!rst_n) reg_ready |-> reg_valid;
  endproperty
  a_reg_ready_needs_valid :
  assert property (p_reg_ready_needs_valid);

  property p_one_responder;
    @(posedge clk) disable iff (!rst_n) !(engine_rsp.ready && code_mem_rsp.ready);
  endproperty
  a_one_responder :
  assert property (p_one_responder);

  // Dump stream held while stalled
  property p_dump_stable;
    @(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready |=> dump_valid && $stable(
        dump
    );
  endproperty
  a_dump_stable :
  assert property (p_dump_stable);

  // Acquisition request held until ready
  property p_acq_req_stable;
    @(posedge clk) disable iff (!rst_n) acq_valid && !acq_ready |=> acq_valid && $stable(
        acq_slot
    ) && $stable(
        acq_word
    );
  endproperty
  a_acq_req_stable :
  assert property (p_acq_req_stable);

endmodule
