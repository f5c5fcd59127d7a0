// Front end and timebase bench

module tb_time (
    input  logic                               clk_adc,
    input  logic                               rst_adc_n,
    input  logic                               clk_core,
    input  logic                               rst_core_n,
    input  logic [  cg_pkg::AdcBits-1:0]       adc_i,
    input  logic [  cg_pkg::AdcBits-1:0]       adc_q,
    input  logic [cg_pkg::NumEvents-1:0]       event_in,
    input  logic                               reg_valid,
    input  logic                               reg_write,
    input  logic [                 19:0]       reg_addr,
    input  logic [                 31:0]       reg_wdata,
    output logic                               reg_ready,
    output logic                               reg_error,
    output logic [                 31:0]       reg_rdata,
    output logic                               pps_out,
    output logic                               strobe_valid,
    output logic [                 63:0]       strobe_index,
    output logic                               pop,
    output logic [                 15:0]       pop_id,
    output logic [cg_pkg::NumEvents-1:0]       mark_valid,
    output logic [cg_pkg::NumEvents-1:0][63:0] mark_sample,
    output logic [cg_pkg::NumEvents-1:0][ 3:0] mark_cycle,
    output logic [cg_pkg::NumEvents-1:0]       mark_ok
);

  logic                                        rst_adc_sync_n;
  logic                                        rst_core_sync_n;
  cg_pkg::cg_sample_t                          sample;
  cg_pkg::cg_strobe_t                          strobe;
  cg_pkg::cg_fe_tap_t                          tap;
  cg_pkg::cg_reg_req_t                         tb_req;
  cg_pkg::cg_reg_rsp_t                         tb_rsp;
  cg_pkg::cg_mark_t    [cg_pkg::NumEvents-1:0] mark;
  logic                [cg_pkg::NumEvents-1:0] event_sync;
  logic                [ cg_pkg::GainBits-1:0] gain;
  logic                [                 63:0] meas_sample;
  logic                                        gap_evt;
  logic                                        overflow_evt;
  logic                                        notch_lock_evt;
  logic                                        blank_rate_evt;
  logic                                        meas_bank;
  logic                                        meas_full;
  logic                                        release_ack;
  logic                                        meas_ready_evt;
  logic                                        epoch_drop_evt;
  logic                                        mark_evt;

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

  // Front end with its register block idle
  cg_frontend u_frontend (
      .clk_adc         (clk_adc),
      .rst_adc_n       (rst_adc_sync_n),
      .adc_i           (adc_i),
      .adc_q           (adc_q),
      .agc_gain_o      (gain),
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_sync_n),
      .sample_o        (sample),
      .reg_req_i       ('0),
      .reg_rsp_o       (),
      .tap_o           (tap),
      .gap_evt_o       (gap_evt),
      .overflow_evt_o  (overflow_evt),
      .notch_lock_evt_o(notch_lock_evt),
      .blank_rate_evt_o(blank_rate_evt)
  );

  // Synchronize the event inputs as the top level does
  cg_sync_2ff #(
      .Width(cg_pkg::NumEvents)
  ) u_event_sync (
      .clk  (clk_core),
      .rst_n(rst_core_sync_n),
      .d_i  (event_in),
      .q_o  (event_sync)
  );

  // Timebase on the bench's register port
  assign tb_req = '{valid: reg_valid, write: reg_write, addr: reg_addr, wdata: reg_wdata};

  cg_timebase u_timebase (
      .clk               (clk_core),
      .rst_n             (rst_core_sync_n),
      .sample_i          (sample),
      .strobe_o          (strobe),
      .reg_req_i         (tb_req),
      .reg_rsp_o         (tb_rsp),
      .meas_bank_o       (meas_bank),
      .meas_full_o       (meas_full),
      .meas_sample_o     (meas_sample),
      .meas_release_i    (1'b0),
      .meas_release_ack_o(release_ack),
      .meas_owned_i      (1'b0),
      .meas_ready_evt_o  (meas_ready_evt),
      .epoch_drop_evt_o  (epoch_drop_evt),
      .pps_o             (pps_out),
      .event_i           (event_sync),
      .mark_valid_o      (mark_valid),
      .mark_o            (mark),
      .mark_evt_o        (mark_evt)
  );

  // Show the pops with the sample they take, and the published marks
  assign reg_ready    = tb_rsp.ready;
  assign reg_error    = tb_rsp.error;
  assign reg_rdata    = tb_rsp.rdata;
  assign strobe_valid = strobe.valid;
  assign strobe_index = strobe.index;
  assign pop          = u_frontend.fifo_pop;
  assign pop_id       = {u_frontend.fifo_data.q, u_frontend.fifo_data.i};

  for (genvar k = 0; k < cg_pkg::NumEvents; k++) begin : gen_mark
    assign mark_sample[k] = mark[k].sample;
    assign mark_cycle[k]  = mark[k].cycle;
    assign mark_ok[k]     = mark[k].valid;
  end

endmodule
