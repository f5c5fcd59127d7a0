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
    input  axi_rsp_t                          m_axi_rsp,
    output logic                              irq
);

  localparam int NumEngines = cg_pkg::NumEngines;
  localparam int NumSlots = cg_pkg::NumSlots;
  localparam int ChannelWidth = cg_pkg::ChannelWidth;
  localparam int DumpQueueDepth = 4;

  import cg_pkg::IrqSampleGap;
  import cg_pkg::IrqFifoOverflow;
  import cg_pkg::IrqDumpOverrun;
  import cg_pkg::IrqLateUpdate;
  import cg_pkg::IrqUpdateOverrun;
  import cg_pkg::IrqMeasReady;
  import cg_pkg::IrqEpochDrop;
  import cg_pkg::IrqNotchLock;
  import cg_pkg::IrqBlankRate;
  import cg_pkg::IrqStateChange;
  import cg_pkg::IrqChannelLost;
  import cg_pkg::IrqRing0Written;
  import cg_pkg::IrqRing1Written;
  import cg_pkg::IrqRing0Threshold;
  import cg_pkg::IrqRing1Threshold;
  import cg_pkg::IrqRingError;
  import cg_pkg::IrqRecordDrop;
  import cg_pkg::IrqEventMark;
  import cg_pkg::IrqAcqDone;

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

  // Sample path
  cg_pkg::cg_sample_t sample;
  cg_pkg::cg_strobe_t strobe;
  logic [cg_pkg::NumEvents-1:0] event_sync;

  // Measurement banks
  logic meas_bank;
  logic meas_full;
  logic [cg_pkg::SampleWidth-1:0] meas_sample;
  logic meas_release;
  logic meas_release_ack;
  logic meas_owned;
  logic [NumEngines-1:0] meas_rd_valid;
  logic [cg_pkg::SlotWidth-1:0] meas_rd_slot;
  cg_pkg::cg_meas_t [NumEngines-1:0] meas_rd_data;

  // Event marks
  logic [cg_pkg::NumEvents-1:0] mark_valid;
  cg_pkg::cg_mark_t [cg_pkg::NumEvents-1:0] mark;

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
  dump_t dump_queue;
  logic dump_queue_valid;
  logic dump_queue_ready;

  acq_rsp_t [NumEngines-1:0] acq_rsp;
  acq_req_t acq_rd_req;
  logic [cg_pkg::EngineWidth-1:0] acq_rd_engine;
  logic acq_done_evt;
  logic acq_record_valid;
  logic acq_record_taken;
  cg_acq_pkg::record_t acq_record;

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
  logic notch_lock_evt;
  logic blank_rate_evt;

  cg_pkg::cg_fe_tap_t fe_tap;

  logic meas_ready_evt;
  logic epoch_drop_evt;
  logic [NumEngines-1:0] dump_overrun;
  logic [NumEngines-1:0] late_update;
  logic [NumEngines-1:0] update_overrun;

  // Coefficient banks in use
  cg_pkg::cg_coef_use_t [NumEngines-1:0] coef_use;
  logic [NumEngines-1:0][cg_pkg::NumSlots-1:0][cg_pkg::NumCoefBanks-1:0] coef_hold;

  logic state_change_evt;
  logic lost_evt;
  logic mark_evt;
  logic [cg_pkg::NumRings-1:0] ring_written;
  logic [cg_pkg::NumRings-1:0] ring_threshold;
  logic ring_error;
  logic record_drop;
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
      .clk_adc         (clk_adc),
      .rst_adc_n       (rst_adc_sync_n),
      .adc_i           (adc_i),
      .adc_q           (adc_q),
      .agc_gain_o      (agc_gain),
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_sync_n),
      .sample_o        (sample),
      .reg_req_i       (fe_req),
      .reg_rsp_o       (fe_rsp),
      .tap_o           (fe_tap),
      .gap_evt_o       (gap_evt),
      .overflow_evt_o  (overflow_evt),
      .notch_lock_evt_o(notch_lock_evt),
      .blank_rate_evt_o(blank_rate_evt)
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
      .clk               (clk_core),
      .rst_n             (rst_core_sync_n),
      .sample_i          (sample),
      .strobe_o          (strobe),
      .reg_req_i         (tb_req),
      .reg_rsp_o         (tb_rsp),
      .meas_bank_o       (meas_bank),
      .meas_full_o       (meas_full),
      .meas_sample_o     (meas_sample),
      .meas_release_i    (meas_release),
      .meas_release_ack_o(meas_release_ack),
      .meas_owned_i      (meas_owned),
      .meas_ready_evt_o  (meas_ready_evt),
      .epoch_drop_evt_o  (epoch_drop_evt),
      .pps_o             (pps_out),
      .event_i           (event_sync),
      .mark_valid_o      (mark_valid),
      .mark_o            (mark),
      .mark_evt_o        (mark_evt)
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
        .meas_rd_valid_i (meas_rd_valid[e]),
        .meas_rd_slot_i  (meas_rd_slot),
        .meas_rd_data_o  (meas_rd_data[e]),
        .dump_overrun_o  (dump_overrun[e]),
        .late_update_o   (late_update[e]),
        .update_overrun_o(update_overrun[e]),
        .coef_use_o      (coef_use[e]),
        .coef_hold_o     (coef_hold[e])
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
        .acq_req_i   (acq_rd_engine == cg_pkg::EngineWidth'(e) ? acq_rd_req : '0),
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

  // Queue the dumps for the TLP
  // The TLP takes a dump only once per frame, so the queue frees the engines' single dump
  // entries at the arbiter's rate.
  cg_dump_fifo #(
      .item_t(dump_t),
      .Depth (DumpQueueDepth)
  ) u_dump_fifo (
      .clk        (clk_core),
      .rst_n      (rst_core_sync_n),
      .in_i       (dump_out),
      .in_valid_i (dump_out_valid),
      .in_ready_o (dump_out_ready),
      .out_o      (dump_queue),
      .out_valid_o(dump_queue_valid),
      .out_ready_i(dump_queue_ready)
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
      .dump_i        (dump_queue),
      .dump_valid_i  (dump_queue_valid),
      .dump_ready_o  (dump_queue_ready),
      .result_o      (tlp_result),
      .result_valid_o(tlp_result_valid),
      .result_ready_i(tlp_result_ready),
      .reg_req_i     (coef_req),
      .reg_rsp_o     (coef_rsp),
      .coef_hold_i   (coef_hold),
      .coef_use_i    (coef_use)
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
    irq_evt                    = '0;
    irq_evt[IrqSampleGap]      = gap_evt;
    irq_evt[IrqFifoOverflow]   = overflow_evt;
    irq_evt[IrqDumpOverrun]    = |dump_overrun;
    irq_evt[IrqLateUpdate]     = |late_update;
    irq_evt[IrqUpdateOverrun]  = |update_overrun;
    irq_evt[IrqMeasReady]      = meas_ready_evt;
    irq_evt[IrqEpochDrop]      = epoch_drop_evt;

    // Front end
    irq_evt[IrqNotchLock]      = notch_lock_evt;
    irq_evt[IrqBlankRate]      = blank_rate_evt;

    // Acquisition
    irq_evt[IrqAcqDone]        = acq_done_evt;

    // Record rings and event marks
    irq_evt[IrqRing0Written]   = ring_written[0];
    irq_evt[IrqRing1Written]   = ring_written[1];
    irq_evt[IrqRing0Threshold] = ring_threshold[0];
    irq_evt[IrqRing1Threshold] = ring_threshold[1];
    irq_evt[IrqRingError]      = ring_error;
    irq_evt[IrqRecordDrop]     = record_drop;
    irq_evt[IrqEventMark]      = mark_evt;

    // Channel controller
    irq_evt[IrqStateChange]    = state_change_evt;
    irq_evt[IrqChannelLost]    = lost_evt;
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

  // Record writer
  // The dump copy is taken at the arbiter's output handshake, whoever drains the stream.
  cg_rec_writer #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .dump_t   (dump_t)
  ) u_rec_writer (
      .clk               (clk_core),
      .rst_n             (rst_core_sync_n),
      .reg_req_i         (ring_req),
      .reg_rsp_o         (ring_rsp),
      .m_axi_req_o       (m_axi_req),
      .m_axi_rsp_i       (m_axi_rsp),
      .dump_i            (dump_out),
      .dump_fire_i       (dump_out_valid && dump_out_ready),
      .meas_full_i       (meas_full),
      .meas_sample_i     (meas_sample),
      .meas_release_o    (meas_release),
      .meas_release_ack_i(meas_release_ack),
      .meas_owned_o      (meas_owned),
      .meas_rd_valid_o   (meas_rd_valid),
      .meas_rd_slot_o    (meas_rd_slot),
      .meas_rd_data_i    (meas_rd_data),
      .mark_valid_i      (mark_valid),
      .mark_i            (mark),
      .acq_valid_i       (acq_record_valid),
      .acq_i             (acq_record),
      .acq_taken_o       (acq_record_taken),
      .written_evt_o     (ring_written),
      .threshold_evt_o   (ring_threshold),
      .error_evt_o       (ring_error),
      .drop_evt_o        (record_drop)
  );

  // Acquisition engine
  cg_acq #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .acq_req_t(acq_req_t),
      .acq_rsp_t(acq_rsp_t)
  ) u_acq (
      .clk           (clk_core),
      .rst_n         (rst_core_sync_n),
      .reg_req_i     (acq_req),
      .reg_rsp_o     (acq_rsp_bus),
      .tap_i         (fe_tap),
      .strobe_i      (strobe),
      .rd_req_o      (acq_rd_req),
      .rd_engine_o   (acq_rd_engine),
      .rd_rsp_i      (acq_rsp[acq_rd_engine]),
      .done_evt_o    (acq_done_evt),
      .record_valid_o(acq_record_valid),
      .record_ready_i(acq_record_taken),
      .record_o      (acq_record)
  );

`ifndef SYNTHESIS
  // Send every update to an existing channel
  assert property (@(posedge clk_core) disable iff (!rst_core_sync_n)
                   loop_update_valid |-> loop_update.channel < ChannelWidth'(cg_pkg::NumChannels))
  else $error("update for channel %0d", loop_update.channel);

  // Issue no memory write and accept no response in reset
  assert property (@(posedge clk_core) !rst_core_sync_n |-> !m_axi_req.awvalid &&
                   !m_axi_req.wvalid && !m_axi_req.bready)
  else $error("memory master active in reset");
`endif

endmodule
