// Record writer

module cg_rec_writer #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    parameter type axi_req_t = cg_pkg::cg_axi_wr_req_t,
    parameter type axi_rsp_t = cg_pkg::cg_axi_wr_rsp_t,
    parameter type dump_t = cg_pkg::cg_dump_t,
    parameter type acq_record_t = cg_acq_pkg::record_t,
    parameter int unsigned DumpDepth = cg_pkg::NumChannels,
    parameter int unsigned MaxBursts = 8,
    localparam int NumRings = cg_pkg::NumRings,
    localparam int NumEngines = cg_pkg::NumEngines,
    localparam int NumEvents = cg_pkg::NumEvents,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int SampleWidth = cg_pkg::SampleWidth
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  reg_req_t                           reg_req_i,
    output reg_rsp_t                           reg_rsp_o,
    output axi_req_t                           m_axi_req_o,
    input  axi_rsp_t                           m_axi_rsp_i,
    // Waive the dump fields that the record does not carry.
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t                              dump_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               dump_fire_i,
    input  logic                               meas_full_i,
    input  logic             [SampleWidth-1:0] meas_sample_i,
    output logic                               meas_release_o,
    input  logic                               meas_release_ack_i,
    output logic                               meas_owned_o,
    output logic             [ NumEngines-1:0] meas_rd_valid_o,
    output logic             [  SlotWidth-1:0] meas_rd_slot_o,
    input  cg_pkg::cg_meas_t [ NumEngines-1:0] meas_rd_data_i,
    input  logic             [  NumEvents-1:0] mark_valid_i,
    input  cg_pkg::cg_mark_t [  NumEvents-1:0] mark_i,
    input  logic                               acq_valid_i,
    input  acq_record_t                        acq_i,
    output logic                               acq_taken_o,
    output logic             [   NumRings-1:0] written_evt_o,
    output logic             [   NumRings-1:0] threshold_evt_o,
    output logic                               error_evt_o,
    output logic                               drop_evt_o
);

  import cg_pkg::*;

  typedef logic [RingPtrWidth-1:0] ptr_t;

  // Ring state
  logic [NumRings-1:0] enable;
  ptr_t [NumRings-1:0] next;
  ptr_t [NumRings-1:0] free;
  ptr_t [NumRings-1:0] last;
  logic [NumRings-1:0][UnitAddrWidth-1:0] base;
  logic meas_enable;
  logic event_enable;
  logic [NumChannels-1:0] dump_enable;

  // Record flow
  logic reserve;
  logic reserve_ring;
  logic [RecUnitsWidth-1:0] reserve_units;
  logic drop;
  logic drop_ring;
  logic [NumEvents-1:0] mark_lost;
  logic rec_valid;
  logic rec_ready;
  logic rec_ring;
  ptr_t rec_start;
  logic [RecUnitsWidth-1:0] rec_units;
  logic beat_valid;
  logic [MemDataWidth-1:0] beat_data;
  logic beat_ready;
  logic meas_busy;
  logic done;
  logic done_ring;
  logic [RecUnitsWidth-1:0] done_units;
  logic done_ok;
  logic error;
  logic error_ring;

  // Dump copies
  cg_rec_dump_t dump_copy;
  cg_rec_dump_t dump_head;
  logic dump_wanted;
  logic dump_push;
  logic dump_lost;
  logic dump_pop;
  logic dump_empty;
  logic dump_full;

  cg_rec_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .reserve_i      (reserve),
      .reserve_ring_i (reserve_ring),
      .reserve_units_i(reserve_units),
      .drop_i         (drop),
      .drop_ring_i    (drop_ring),
      .dump_lost_i    (dump_lost),
      .mark_lost_i    (mark_lost),
      .meas_busy_i    (meas_busy),
      .done_i         (done),
      .done_ring_i    (done_ring),
      .done_units_i   (done_units),
      .done_ok_i      (done_ok),
      .error_i        (error),
      .error_ring_i   (error_ring),
      .enable_o       (enable),
      .next_o         (next),
      .free_o         (free),
      .last_o         (last),
      .base_o         (base),
      .meas_enable_o  (meas_enable),
      .event_enable_o (event_enable),
      .dump_enable_o  (dump_enable),
      .written_evt_o  (written_evt_o),
      .threshold_evt_o(threshold_evt_o),
      .error_evt_o    (error_evt_o),
      .drop_evt_o     (drop_evt_o)
  );

  // Copy the dumps of the enabled channels
  always_comb begin
    dump_copy               = '0;
    dump_copy.channel       = dump_i.channel;
    dump_copy.sample        = dump_i.sample;
    dump_copy.period_count  = dump_i.period_count;
    dump_copy.ms_in_code    = dump_i.ms_in_code;
    dump_copy.overlay_index = dump_i.overlay_index;
    dump_copy.carr_freq     = dump_i.carr_freq;
    dump_copy.code_freq     = dump_i.code_freq;
    dump_copy.pilot_sel     = dump_i.settings.pilot_sel;
    dump_copy.b6_blank      = dump_i.settings.b6_blank;
    dump_copy.b6_invert     = dump_i.settings.b6_invert;
    dump_copy.code_ms       = dump_i.settings.code_ms;
    dump_copy.tlp_mode      = dump_i.settings.tlp_mode;
    dump_copy.coef_bank     = dump_i.settings.coef_bank;
    dump_copy.rho           = dump_i.settings.rho;
    dump_copy.beta          = dump_i.settings.beta;
    dump_copy.dump_ms       = dump_i.dump_ms;
    dump_copy.overlay_wipe  = dump_i.overlay_wipe;
    dump_copy.saturated     = dump_i.saturated;
    dump_copy.restart       = dump_i.restart;
    dump_copy.cmd_seq       = dump_i.cmd_seq;
    dump_copy.state         = dump_i.state;
    dump_copy.overlay_bit   = dump_i.overlay_bit;
    dump_copy.acc           = dump_i.acc;
  end

  assign dump_wanted = dump_fire_i && dump_i.channel < ChannelWidth'(NumChannels) &&
      dump_enable[dump_i.channel];
  assign dump_push = dump_wanted && !dump_full;
  assign dump_lost = dump_wanted && dump_full;

  cg_rec_dump_buf #(
      .item_t(cg_rec_dump_t),
      .Depth (DumpDepth)
  ) u_dump_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (dump_push),
      .item_i (dump_copy),
      .pop_i  (dump_pop),
      .item_o (dump_head),
      .empty_o(dump_empty),
      .full_o (dump_full)
  );

  cg_rec_build #(
      .acq_record_t(acq_record_t)
  ) u_build (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable_i          (enable),
      .free_i            (free),
      .next_i            (next),
      .meas_enable_i     (meas_enable),
      .event_enable_i    (event_enable),
      .reserve_o         (reserve),
      .reserve_ring_o    (reserve_ring),
      .reserve_units_o   (reserve_units),
      .drop_o            (drop),
      .drop_ring_o       (drop_ring),
      .mark_lost_o       (mark_lost),
      .rec_valid_o       (rec_valid),
      .rec_ready_i       (rec_ready),
      .rec_ring_o        (rec_ring),
      .rec_start_o       (rec_start),
      .rec_units_o       (rec_units),
      .beat_valid_o      (beat_valid),
      .beat_data_o       (beat_data),
      .beat_ready_i      (beat_ready),
      .meas_full_i       (meas_full_i),
      .meas_sample_i     (meas_sample_i),
      .meas_release_o    (meas_release_o),
      .meas_release_ack_i(meas_release_ack_i),
      .meas_busy_o       (meas_busy),
      .meas_rd_valid_o   (meas_rd_valid_o),
      .meas_rd_slot_o    (meas_rd_slot_o),
      .meas_rd_data_i    (meas_rd_data_i),
      .mark_valid_i      (mark_valid_i),
      .mark_i            (mark_i),
      .dump_empty_i      (dump_empty),
      .dump_i            (dump_head),
      .dump_pop_o        (dump_pop),
      .acq_valid_i       (acq_valid_i),
      .acq_i             (acq_i),
      .acq_taken_o       (acq_taken_o)
  );

  cg_rec_axi #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .MaxBursts(MaxBursts)
  ) u_axi (
      .clk         (clk),
      .rst_n       (rst_n),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_ring_i  (rec_ring),
      .rec_start_i (rec_start),
      .rec_units_i (rec_units),
      .base_i      (base),
      .last_i      (last),
      .beat_valid_i(beat_valid),
      .beat_data_i (beat_data),
      .beat_ready_o(beat_ready),
      .m_axi_req_o (m_axi_req_o),
      .m_axi_rsp_i (m_axi_rsp_i),
      .done_o      (done),
      .done_ring_o (done_ring),
      .done_units_o(done_units),
      .done_ok_o   (done_ok),
      .error_o     (error),
      .error_ring_o(error_ring)
  );

  // Keep MEAS_RELEASE refused while the writer may still hold a bank
  assign meas_owned_o = meas_enable | meas_busy;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Issue nothing and accept no response in reset
  assert property (@(posedge clk) !rst_n |-> !m_axi_req_o.awvalid && !m_axi_req_o.wvalid &&
                   !m_axi_req_o.bready)
  else $error("memory master active in reset");

  // Copy a dump only when it is handed over
  assert property (@(posedge clk) disable iff (!rst_n) dump_push |-> dump_fire_i)
  else $error("dump copied without a handshake");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
