// Sample front end

module cg_frontend #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                                      clk_adc,
    input  logic                                      rst_adc_n,
    input  logic               [ cg_pkg::AdcBits-1:0] adc_i,
    input  logic               [ cg_pkg::AdcBits-1:0] adc_q,
    output logic               [cg_pkg::GainBits-1:0] agc_gain_o,
    input  logic                                      clk_core,
    input  logic                                      rst_core_n,
    output cg_pkg::cg_sample_t                        sample_o,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output cg_pkg::cg_fe_tap_t                        tap_o,
    output logic                                      gap_evt_o,
    output logic                                      overflow_evt_o,
    output logic                                      notch_lock_evt_o,
    output logic                                      blank_rate_evt_o
);

  localparam int AdcBits = cg_pkg::AdcBits;
  localparam int GainBits = cg_pkg::GainBits;
  localparam int FifoDepth = cg_pkg::CG_CFG.sample_fifo_depth;
  localparam int FifoCountWidth = $clog2(FifoDepth) + 1;
  localparam int WordBits = cg_pkg::FeWordBits;
  localparam int IndexBits = cg_pkg::SampleWidth;
  localparam int HalfBits = IndexBits / 2;
  localparam logic [GainBits-1:0] GainReset = 6'd32;

  typedef struct packed {
    logic signed [AdcBits-1:0] i;
    logic signed [AdcBits-1:0] q;
  } adc_pair_t;

  // ADC domain
  adc_pair_t                                           adc_pair_q;
  logic                                                adc_valid_q;
  logic                                                fifo_full;
  logic                                                overflow_adc;

  // Core domain sample path
  logic                                                fifo_valid;
  adc_pair_t                                           fifo_data;
  logic                     [FifoCountWidth-1:0]       fifo_count;
  logic                                                fifo_pop;
  logic                                                active;
  logic                                                commit;
  cg_pkg::cg_fe_word_t                                 raw_q;
  cg_pkg::cg_fe_word_t                                 dc_word;
  cg_pkg::cg_fe_word_t                                 blank_word;
  cg_pkg::cg_fe_word_t      [               1:0]       notch_word;
  cg_pkg::cg_fe_peer_t                                 notch_peer;
  cg_pkg::cg_fe_cascade_t                              notch_cascade;
  cg_pkg::cg_fe_tap_t                                  tap_q;
  logic                     [      HalfBits-1:0]       tap_low_q;
  logic                     [      HalfBits-1:0]       tap_high_q;
  logic                                                tap_carry_q;
  logic                                                requant_busy;
  logic                                                commit_done;
  logic                                                scaled_valid;
  logic                                                scaled_commit;
  logic signed              [              19:0]       scaled_i;
  logic signed              [              19:0]       scaled_q;

  // Settings and state
  logic                     [               7:0]       scale;
  logic                                                dc_enable;
  logic                     [               3:0]       dc_shift;
  cg_pkg::cg_fe_blank_cfg_t                            blank_cfg;
  cg_pkg::cg_fe_agc_cfg_t                              agc_cfg;
  logic                                                round_sym;
  logic                                                req_bypass;
  cg_pkg::cg_fe_notch_cfg_t [               1:0]       notch_cfg;
  logic                     [              15:0]       separation;
  logic                                                gain_write;
  logic                     [      GainBits-1:0]       gain_wdata;
  logic                     [      GainBits-1:0]       gain;
  logic                                                gain_send;
  logic                                                gain_busy;
  logic                                                blank_clear;
  logic                                                clip_clear;
  logic signed              [              19:0]       dc_i;
  logic signed              [              19:0]       dc_q;
  logic                     [              31:0]       blank_count;
  logic                     [              11:0]       blank_threshold;
  logic                     [              24:0]       blank_window;
  logic                     [              24:0]       agc_high;
  logic                     [              24:0]       agc_low;
  logic                     [              31:0]       agc_windows;
  logic                     [              31:0]       clips;
  logic signed              [               1:0][15:0] notch_z_re;
  logic signed              [               1:0][15:0] notch_z_im;
  logic                     [               1:0][31:0] notch_power;
  logic                     [               1:0]       notch_locked;
  logic                     [               1:0]       notch_applied;
  logic                     [               1:0]       notch_lock_evt;

  // Register the ADC sample
  always_ff @(posedge clk_adc or negedge rst_adc_n) begin
    if (!rst_adc_n) begin
      adc_pair_q  <= '0;
      adc_valid_q <= 1'b0;
    end else begin
      adc_pair_q  <= '{i: adc_i, q: adc_q};
      adc_valid_q <= 1'b1;
    end
  end

  // Cross into the core
  // The write side refuses samples while either domain is in reset, and a sample refused for a
  // full FIFO counts as an overflow.
  // Waive the open write ready, as a refused sample is dropped and only the full flag matters.
  // verilator lint_off PINCONNECTEMPTY
  cg_async_fifo #(
      .data_t(adc_pair_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .wr_clk    (clk_adc),
      .wr_rst_n  (rst_adc_n),
      .wr_valid_i(adc_valid_q),
      .wr_data_i (adc_pair_q),
      .wr_ready_o(),
      .wr_full_o (fifo_full),
      .rd_clk    (clk_core),
      .rd_rst_n  (rst_core_n),
      .rd_valid_o(fifo_valid),
      .rd_data_o (fifo_data),
      .rd_count_o(fifo_count),
      .rd_ready_i(fifo_pop)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign overflow_adc = adc_valid_q & fifo_full;

  cg_pulse_sync u_overflow_sync (
      .src_clk    (clk_adc),
      .src_rst_n  (rst_adc_n),
      .src_pulse_i(overflow_adc),
      .dst_clk    (clk_core),
      .dst_rst_n  (rst_core_n),
      .dst_pulse_o(overflow_evt_o)
  );

  // Pace the samples
  cg_fe_pacer #(
      .CountWidth(FifoCountWidth)
  ) u_pacer (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .fifo_valid_i(fifo_valid),
      .fifo_count_i(fifo_count),
      .fifo_pop_o  (fifo_pop),
      .issued_i    (sample_o.valid),
      .active_o    (active),
      .gap_evt_o   (gap_evt_o)
  );

  // Widen the popped sample
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      raw_q <= '0;
    end else begin
      raw_q.valid <= fifo_pop;
      if (fifo_pop) begin
        raw_q.commit <= commit;
        raw_q.i      <= WordBits'(fifo_data.i) <<< (WordBits - AdcBits);
        raw_q.q      <= WordBits'(fifo_data.q) <<< (WordBits - AdcBits);
      end
    end
  end

  // Remove DC
  cg_fe_dc u_dc (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .word_i  (raw_q),
      .enable_i(dc_enable),
      .shift_i (dc_shift),
      .word_o  (dc_word),
      .dc_i_o  (dc_i),
      .dc_q_o  (dc_q)
  );

  // Blank pulses
  cg_fe_blank u_blank (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .word_i        (dc_word),
      .cfg_i         (blank_cfg),
      .count_clear_i (blank_clear),
      .word_o        (blank_word),
      .count_o       (blank_count),
      .threshold_o   (blank_threshold),
      .window_count_o(blank_window),
      .rate_evt_o    (blank_rate_evt_o)
  );

  // Notch two interferers
  // Waive the cascade output of the first notch, which only the last one drives back.
  // verilator lint_off PINCONNECTEMPTY
  cg_fe_notch #(
      .Exclude(1'b0),
      .Cascade(1'b1)
  ) u_notch1 (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .word_i      (blank_word),
      .peer_i      ('0),
      .cascade_i   (notch_cascade),
      .cfg_i       (notch_cfg[0]),
      .separation_i(separation),
      .word_o      (notch_word[0]),
      .peer_o      (notch_peer),
      .cascade_o   (),
      .z_re_o      (notch_z_re[0]),
      .z_im_o      (notch_z_im[0]),
      .power_o     (notch_power[0]),
      .locked_o    (notch_locked[0]),
      .applied_o   (notch_applied[0]),
      .lock_evt_o  (notch_lock_evt[0])
  );

  // Waive the peer output of the last notch, which has no successor.
  cg_fe_notch #(
      .Exclude(1'b1),
      .Cascade(1'b0)
  ) u_notch2 (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .word_i      (notch_word[0]),
      .peer_i      (notch_peer),
      .cascade_i   ('0),
      .cfg_i       (notch_cfg[1]),
      .separation_i(separation),
      .word_o      (notch_word[1]),
      .peer_o      (),
      .cascade_o   (notch_cascade),
      .z_re_o      (notch_z_re[1]),
      .z_im_o      (notch_z_im[1]),
      .power_o     (notch_power[1]),
      .locked_o    (notch_locked[1]),
      .applied_o   (notch_applied[1]),
      .lock_evt_o  (notch_lock_evt[1])
  );
  // verilator lint_on PINCONNECTEMPTY

  assign notch_lock_evt_o = |notch_lock_evt;

  // Tap the cleaned stream
  // The upper index half follows one cycle after a carry, long before the next sample.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tap_q       <= '0;
      tap_low_q   <= '0;
      tap_high_q  <= '0;
      tap_carry_q <= 1'b0;
    end else begin
      tap_q.valid <= notch_word[1].valid;
      tap_carry_q <= notch_word[1].valid & (tap_low_q == '1);
      if (notch_word[1].valid) begin
        tap_q.index <= {tap_high_q, tap_low_q};
        tap_q.i     <= notch_word[1].i;
        tap_q.q     <= notch_word[1].q;
        tap_low_q   <= tap_low_q + HalfBits'(1);
      end
      if (tap_carry_q) begin
        tap_high_q <= tap_high_q + HalfBits'(1);
      end
    end
  end

  assign tap_o = tap_q;

  // Requantize to four bits
  cg_fe_requant u_requant (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .word_i         (notch_word[1]),
      .round_sym_i    (round_sym),
      .bypass_i       (req_bypass),
      .scale_i        (scale),
      .clip_clear_i   (clip_clear),
      .sample_o       (sample_o),
      .commit_o       (commit_done),
      .scaled_valid_o (scaled_valid),
      .scaled_commit_o(scaled_commit),
      .scaled_i_o     (scaled_i),
      .scaled_q_o     (scaled_q),
      .clips_o        (clips),
      .busy_o         (requant_busy)
  );

  // Gather the statistics and step the gain
  cg_fe_agc u_agc (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .scaled_valid_i (scaled_valid),
      .scaled_commit_i(scaled_commit),
      .scaled_i_i     (scaled_i),
      .scaled_q_i     (scaled_q),
      .cfg_i          (agc_cfg),
      .host_write_i   (gain_write),
      .host_gain_i    (gain_wdata),
      .gain_o         (gain),
      .gain_send_o    (gain_send),
      .high_count_o   (agc_high),
      .low_count_o    (agc_low),
      .windows_o      (agc_windows)
  );

  // Decode the registers
  cg_fe_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .pop_i            (fifo_pop),
      .commit_o         (commit),
      .commit_done_i    (commit_done),
      .scale_o          (scale),
      .requant_busy_i   (requant_busy),
      .dc_enable_o      (dc_enable),
      .dc_shift_o       (dc_shift),
      .blank_cfg_o      (blank_cfg),
      .agc_cfg_o        (agc_cfg),
      .round_sym_o      (round_sym),
      .req_bypass_o     (req_bypass),
      .notch_cfg_o      (notch_cfg),
      .separation_o     (separation),
      .gain_write_o     (gain_write),
      .gain_wdata_o     (gain_wdata),
      .blank_clear_o    (blank_clear),
      .clip_clear_o     (clip_clear),
      .active_i         (active),
      .gain_i           (gain),
      .dc_i_i           (dc_i),
      .dc_q_i           (dc_q),
      .blank_count_i    (blank_count),
      .blank_threshold_i(blank_threshold),
      .blank_window_i   (blank_window),
      .agc_high_i       (agc_high),
      .agc_low_i        (agc_low),
      .agc_windows_i    (agc_windows),
      .clips_i          (clips),
      .notch_z_re_i     (notch_z_re),
      .notch_z_im_i     (notch_z_im),
      .notch_power_i    (notch_power),
      .notch_locked_i   (notch_locked),
      .notch_applied_i  (notch_applied)
  );

  // Send the gain word to the ADC domain
  // A word changed while the previous one is crossing is sent once that one has been
  // acknowledged.
  cg_bus_sync #(
      .Width     (GainBits),
      .ResetValue(GainReset)
  ) u_gain_sync (
      .src_clk   (clk_core),
      .src_rst_n (rst_core_n),
      .src_data_i(gain),
      .src_send_i(gain_send),
      .src_busy_o(gain_busy),
      .dst_clk   (clk_adc),
      .dst_rst_n (rst_adc_n),
      .dst_data_o(agc_gain_o)
  );

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Issue samples at least the pacer interval apart
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   sample_o.valid |=> !sample_o.valid [* (cg_pkg::CG_CFG.pacer_interval - 1)])
  else $error("samples closer than the pacer interval");

  // Keep the chain latency fixed, which the PPS lead and the mark delay rely on
  logic [cg_pkg::ChainCycles-1:0] pop_trace_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      pop_trace_q <= '0;
    end else begin
      pop_trace_q <= {pop_trace_q[cg_pkg::ChainCycles-2:0], fifo_pop};
    end
  end

  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   sample_o.valid == pop_trace_q[cg_pkg::ChainCycles-1])
  else $error("sample left the chain off its fixed latency");

  // Queue every gain change for the crossing
  assert property (@(posedge clk_core) disable iff (!rst_core_n) gain_send |=> gain_busy)
  else $error("gain write not queued");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
