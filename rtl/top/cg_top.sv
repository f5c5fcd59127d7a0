// Chlef-GNSS top level

module cg_top #(
    parameter type axil_req_t = cg_pkg::cg_axil_req_t,
    parameter type axil_rsp_t = cg_pkg::cg_axil_rsp_t,
    parameter type axi_req_t  = cg_pkg::cg_axi_wr_req_t,
    parameter type axi_rsp_t  = cg_pkg::cg_axi_wr_rsp_t
) (
    input  logic                              clk_adc,
    input  logic                              rst_adc_n,
    input  logic                              clk_core,
    input  logic                              rst_core_n,
    input  logic      [  cg_pkg::AdcBits-1:0] adc_i,
    input  logic      [  cg_pkg::AdcBits-1:0] adc_q,
    output logic      [ cg_pkg::GainBits-1:0] agc_gain,
    output logic                              pps_out,
    input  logic      [cg_pkg::NumEvents-1:0] event_in,
    input  axil_req_t                         s_axil_req,
    output axil_rsp_t                         s_axil_rsp,
    output axi_req_t                          m_axi_req,
    // Waive the write master's responses, which nothing issues a burst for yet.
    // verilator lint_off UNUSEDSIGNAL
    input  axi_rsp_t                          m_axi_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              irq
);

  localparam int NumEngines = cg_pkg::NumEngines;
  localparam int NumSlots = cg_pkg::NumSlots;
  localparam int ChannelWidth = cg_pkg::ChannelWidth;

  import cg_pkg::IrqSampleGap;
  import cg_pkg::IrqFifoOverflow;
  import cg_pkg::IrqDumpOverrun;
  import cg_pkg::IrqLateUpdate;
  import cg_pkg::IrqUpdateOverrun;
  import cg_pkg::IrqMeasReady;
  import cg_pkg::IrqEpochDrop;
  import cg_pkg::IrqStateChange;
  import cg_pkg::IrqChannelLost;

  typedef cg_pkg::cg_reg_req_t reg_req_t;
  typedef cg_pkg::cg_reg_rsp_t reg_rsp_t;
  typedef cg_pkg::cg_dump_t dump_t;
  typedef cg_pkg::cg_update_t update_t;
  typedef cg_pkg::cg_tlp_result_t tlp_result_t;
  typedef cg_pkg::cg_lock_result_t lock_result_t;
  typedef cg_pkg::cg_refill_req_t refill_req_t;
  typedef cg_pkg::cg_refill_rsp_t refill_rsp_t;
  typedef cg_pkg::cg_acq_rd_req_t acq_req_t;
  typedef cg_pkg::cg_acq_rd_rsp_t acq_rsp_t;

  // Synchronized resets
  logic rst_adc_sync_n;
  logic rst_core_sync_n;
  logic bready_q;

  // Sample path
  cg_pkg::cg_sample_t sample;
  cg_pkg::cg_strobe_t strobe;
  logic [cg_pkg::NumEvents-1:0] event_sync;

  // Measurement banks
  logic meas_bank;
  logic meas_full;

  // Register bus
  reg_req_t tb_req;
  reg_rsp_t tb_rsp;
  reg_req_t fe_req;
  reg_rsp_t fe_rsp;
  reg_req_t [NumEngines-1:0] eng_req;
  reg_rsp_t [NumEngines-1:0] eng_rsp;
  reg_req_t [NumEngines-1:0] cm_req;
  reg_rsp_t [NumEngines-1:0] cm_rsp;
  reg_req_t ring_req;
  reg_rsp_t ring_rsp;
  reg_req_t loop_req;
  reg_rsp_t loop_rsp;
  reg_req_t coef_req;
  reg_rsp_t coef_rsp;
  reg_req_t acq_req;
  reg_rsp_t acq_rsp_bus;

  // Engine streams
  dump_t [NumEngines-1:0] engine_dump;
  logic [NumEngines-1:0] engine_dump_valid;
  logic [NumEngines-1:0] engine_dump_ready;
  refill_req_t [NumEngines-1:0] refill_req;
  refill_rsp_t [NumEngines-1:0] refill_rsp;

  logic [NumEngines-1:0] update_valid;
  logic [NumEngines-1:0] update_ready;
  logic [NumEngines-1:0] update_select;
  dump_t dump_out;
  logic dump_out_valid;
  logic dump_out_ready;

  // Waive the acquisition read port, which has no reader yet.
  // verilator lint_off UNUSEDSIGNAL
  acq_rsp_t [NumEngines-1:0] acq_rsp;
  // verilator lint_on UNUSEDSIGNAL

  // Loop chain
  tlp_result_t tlp_result;
  logic tlp_result_valid;
  logic tlp_result_ready;
  lock_result_t lock_result;
  logic lock_result_valid;
  logic lock_result_ready;
  update_t loop_update;
  logic loop_update_valid;
  logic loop_update_ready;
  cg_pkg::cg_lock_cfg_t lock_cfg;

  // Events
  logic gap_evt;
  logic overflow_evt;
  logic meas_ready_evt;
  logic epoch_drop_evt;
  logic [NumEngines-1:0] dump_overrun;
  logic [NumEngines-1:0] late_update;
  logic [NumEngines-1:0] update_overrun;
  logic state_change_evt;
  logic lost_evt;
  logic [cg_pkg::IrqBits-1:0] irq_evt;

  // Release the resets
  cg_reset_sync u_reset_adc (
      .clk       (clk_adc),
      .rst_n     (rst_adc_n),
      .rst_sync_n(rst_adc_sync_n)
  );

  cg_reset_sync u_reset_core (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .rst_sync_n(rst_core_sync_n)
  );

  // Front end
  cg_frontend #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_frontend (
      .clk_adc       (clk_adc),
      .rst_adc_n     (rst_adc_sync_n),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .agc_gain_o    (agc_gain),
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_sync_n),
      .sample_o      (sample),
      .reg_req_i     (fe_req),
      .reg_rsp_o     (fe_rsp),
      .gap_evt_o     (gap_evt),
      .overflow_evt_o(overflow_evt)
  );

  // Synchronize the event marks
  cg_sync_2ff #(
      .Width(cg_pkg::NumEvents)
  ) u_event_sync (
      .clk  (clk_core),
      .rst_n(rst_core_sync_n),
      .d_i  (event_in),
      .q_o  (event_sync)
  );

  // Timebase
  cg_timebase #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_timebase (
      .clk             (clk_core),
      .rst_n           (rst_core_sync_n),
      .sample_i        (sample),
      .strobe_o        (strobe),
      .reg_req_i       (tb_req),
      .reg_rsp_o       (tb_rsp),
      .meas_bank_o     (meas_bank),
      .meas_full_o     (meas_full),
      .meas_ready_evt_o(meas_ready_evt),
      .epoch_drop_evt_o(epoch_drop_evt),
      .pps_o           (pps_out),
      .event_i         (event_sync)
  );

  // Correlator engines and their code memories
  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine
    cg_corr_engine #(
        .EngineIndex (e),
        .reg_req_t   (reg_req_t),
        .reg_rsp_t   (reg_rsp_t),
        .dump_t      (dump_t),
        .update_t    (update_t),
        .refill_req_t(refill_req_t),
        .refill_rsp_t(refill_rsp_t)
    ) u_engine (
        .clk             (clk_core),
        .rst_n           (rst_core_sync_n),
        .strobe_i        (strobe),
        .reg_req_i       (eng_req[e]),
        .reg_rsp_o       (eng_rsp[e]),
        .update_i        (loop_update),
        .update_valid_i  (update_valid[e]),
        .update_ready_o  (update_ready[e]),
        .dump_o          (engine_dump[e]),
        .dump_valid_o    (engine_dump_valid[e]),
        .dump_ready_i    (engine_dump_ready[e]),
        .refill_req_o    (refill_req[e]),
        .refill_rsp_i    (refill_rsp[e]),
        .meas_bank_i     (meas_bank),
        .meas_full_i     (meas_full),
        .dump_overrun_o  (dump_overrun[e]),
        .late_update_o   (late_update[e]),
        .update_overrun_o(update_overrun[e])
    );

    cg_code_mem #(
        .reg_req_t   (reg_req_t),
        .reg_rsp_t   (reg_rsp_t),
        .refill_req_t(refill_req_t),
        .refill_rsp_t(refill_rsp_t),
        .acq_req_t   (acq_req_t),
        .acq_rsp_t   (acq_rsp_t)
    ) u_code_mem (
        .clk         (clk_core),
        .rst_n       (rst_core_sync_n),
        .refill_req_i(refill_req[e]),
        .refill_rsp_o(refill_rsp[e]),
        .acq_req_i   ('0),
        .acq_rsp_o   (acq_rsp[e]),
        .reg_req_i   (cm_req[e]),
        .reg_rsp_o   (cm_rsp[e])
    );
  end

  // Merge the engine dumps
  cg_dump_arb #(
      .dump_t(dump_t)
  ) u_dump_arb (
      .clk        (clk_core),
      .rst_n      (rst_core_sync_n),
      .in_i       (engine_dump),
      .in_valid_i (engine_dump_valid),
      .in_ready_o (engine_dump_ready),
      .out_o      (dump_out),
      .out_valid_o(dump_out_valid),
      .out_ready_i(dump_out_ready)
  );

  // Run the tracking loops
  cg_tlp #(
      .dump_t   (dump_t),
      .result_t (tlp_result_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_tlp (
      .clk           (clk_core),
      .rst_n         (rst_core_sync_n),
      .dump_i        (dump_out),
      .dump_valid_i  (dump_out_valid),
      .dump_ready_o  (dump_out_ready),
      .result_o      (tlp_result),
      .result_valid_o(tlp_result_valid),
      .result_ready_i(tlp_result_ready),
      .reg_req_i     (coef_req),
      .reg_rsp_o     (coef_rsp)
  );

  // Estimate the lock indicators and C/N0
  cg_lock_est #(
      .result_t(tlp_result_t),
      .lock_t  (lock_result_t)
  ) u_lock_est (
      .clk           (clk_core),
      .rst_n         (rst_core_sync_n),
      .result_i      (tlp_result),
      .result_valid_i(tlp_result_valid),
      .result_ready_o(tlp_result_ready),
      .lock_o        (lock_result),
      .lock_valid_o  (lock_result_valid),
      .lock_ready_i  (lock_result_ready),
      .cfg_i         (lock_cfg)
  );

  // Step the channel states and merge the update
  cg_chan_ctrl #(
      .lock_t   (lock_result_t),
      .update_t (update_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_chan_ctrl (
      .clk               (clk_core),
      .rst_n             (rst_core_sync_n),
      .lock_i            (lock_result),
      .lock_valid_i      (lock_result_valid),
      .lock_ready_o      (lock_result_ready),
      .update_o          (loop_update),
      .update_valid_o    (loop_update_valid),
      .update_ready_i    (loop_update_ready),
      .reg_req_i         (loop_req),
      .reg_rsp_o         (loop_rsp),
      .lock_cfg_o        (lock_cfg),
      .state_change_evt_o(state_change_evt),
      .lost_evt_o        (lost_evt)
  );

  // Route each update to the engine of its channel
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      update_select[e] = loop_update.channel >= ChannelWidth'(NumSlots * e)
          && loop_update.channel < ChannelWidth'(NumSlots * (e + 1));
      update_valid[e] = loop_update_valid && update_select[e];
    end
  end

  assign loop_update_ready = |(update_select & update_ready);

  // Collect the interrupt events
  always_comb begin
    irq_evt                   = '0;
    irq_evt[IrqSampleGap]     = gap_evt;
    irq_evt[IrqFifoOverflow]  = overflow_evt;
    irq_evt[IrqDumpOverrun]   = |dump_overrun;
    irq_evt[IrqLateUpdate]    = |late_update;
    irq_evt[IrqUpdateOverrun] = |update_overrun;
    irq_evt[IrqMeasReady]     = meas_ready_evt;
    irq_evt[IrqEpochDrop]     = epoch_drop_evt;
    irq_evt[IrqStateChange]   = state_change_evt;
    irq_evt[IrqChannelLost]   = lost_evt;
  end

  // Host interface
  cg_host_if #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t)
  ) u_host_if (
      .clk         (clk_core),
      .rst_n       (rst_core_sync_n),
      .s_axil_req_i(s_axil_req),
      .s_axil_rsp_o(s_axil_rsp),
      .tb_req_o    (tb_req),
      .tb_rsp_i    (tb_rsp),
      .fe_req_o    (fe_req),
      .fe_rsp_i    (fe_rsp),
      .eng_req_o   (eng_req),
      .eng_rsp_i   (eng_rsp),
      .cm_req_o    (cm_req),
      .cm_rsp_i    (cm_rsp),
      .ring_req_o  (ring_req),
      .ring_rsp_i  (ring_rsp),
      .loop_req_o  (loop_req),
      .loop_rsp_i  (loop_rsp),
      .coef_req_o  (coef_req),
      .coef_rsp_i  (coef_rsp),
      .acq_req_o   (acq_req),
      .acq_rsp_i   (acq_rsp_bus),
      .irq_evt_i   (irq_evt),
      .irq_o       (irq)
  );

  // Answer the blocks of the units that are not built yet
  cg_reg_reserved #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_ring_reserved (
      .clk      (clk_core),
      .rst_n    (rst_core_sync_n),
      .reg_req_i(ring_req),
      .reg_rsp_o(ring_rsp)
  );

  cg_reg_reserved #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_acq_reserved (
      .clk      (clk_core),
      .rst_n    (rst_core_sync_n),
      .reg_req_i(acq_req),
      .reg_rsp_o(acq_rsp_bus)
  );

  // Keep the memory master idle
  // The record writer will own this port. Until then bready rises from its own flop one cycle
  // after the core leaves reset, so the port is not driven by the reset tree.
  always_ff @(posedge clk_core or negedge rst_core_sync_n) begin
    if (!rst_core_sync_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  always_comb begin
    m_axi_req        = '0;
    m_axi_req.bready = bready_q;
  end

`ifndef SYNTHESIS
  // Send every update to an existing channel
  assert property (@(posedge clk_core) disable iff (!rst_core_sync_n)
                   loop_update_valid |-> loop_update.channel < ChannelWidth'(cg_pkg::NumChannels))
  else $error("update for channel %0d", loop_update.channel);

  // Issue no memory write yet
  assert property (@(posedge clk_core) disable iff (!rst_core_sync_n)
                   !m_axi_req.awvalid && !m_axi_req.wvalid)
  else $error("memory master active before the record writer exists");

  assert property (@(posedge clk_core) disable iff (!rst_core_sync_n) $past(
      rst_core_sync_n
  ) |-> m_axi_req.bready)
  else $error("memory master not ready for a response");

  // Accept no write response in reset
  assert property (@(posedge clk_core) !rst_core_sync_n |-> !m_axi_req.bready)
  else $error("memory master ready in reset");
`endif

endmodule
