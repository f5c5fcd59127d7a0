// Acquisition testbench wrapper

module tb_acq (
    input logic clk,
    input logic rst_n,

    // FFT stream
    input  logic                               valid_i,
    output logic                               ready_o,
    input  logic                               inverse_i,
    input  logic [ cg_acq_pkg::FftInWidth-1:0] re_i,
    input  logic [ cg_acq_pkg::FftInWidth-1:0] im_i,
    output logic                               valid_o,
    output logic                               inverse_o,
    output logic [     cg_acq_pkg::FftLog-1:0] bin_o,
    output logic [cg_acq_pkg::FftOutWidth-1:0] re_o,
    output logic [cg_acq_pkg::FftOutWidth-1:0] im_o,

    // Capture path
    input  logic                                          cap_in_valid,
    input  logic        [        cg_pkg::SampleWidth-1:0] cap_in_index,
    input  logic signed [                           11:0] cap_in_i,
    input  logic signed [                           11:0] cap_in_q,
    input  logic                                          cap_arm,
    input  logic        [        cg_pkg::SampleWidth-1:0] cap_start,
    input  logic        [   cg_acq_pkg::SnapIndexWidth:0] cap_length,
    input  logic        [cg_acq_pkg::DecimScaleWidth-1:0] cap_scale,
    output logic                                          cap_busy,
    output logic        [   cg_acq_pkg::SnapIndexWidth:0] cap_written,
    input  logic                                          cap_read,
    input  logic        [   cg_acq_pkg::SnapRowWidth-1:0] cap_read_row,
    output logic        [  cg_acq_pkg::SnapWordWidth-1:0] cap_read_data,

    // Code samples
    input  logic                              code_start,
    input  logic [  cg_pkg::ChannelWidth-1:0] code_channel,
    input  logic [ cg_pkg::MsInCodeWidth-1:0] code_block,
    input  logic [       cg_pkg::MaskLen-1:0] code_blank,
    output logic                              code_busy,
    output logic                              code_rd_valid,
    output logic [     cg_pkg::SlotWidth-1:0] code_rd_slot,
    output logic [ cg_pkg::CodeWordWidth-1:0] code_rd_word,
    output logic [   cg_pkg::EngineWidth-1:0] code_rd_engine,
    input  logic                              code_rd_ready,
    input  logic                              code_rsp_valid,
    input  logic [                      31:0] code_rsp_data,
    output logic                              code_valid,
    input  logic                              code_ready,
    output logic [cg_acq_pkg::FftInWidth-1:0] code_sample,
    output logic                              code_last,

    // Candidate list
    input  logic                                  cand_clear,
    input  logic [cg_acq_pkg::CellPhaseWidth-1:0] cand_period,
    input  logic                                  cand_valid,
    input  logic [cg_acq_pkg::CellValueWidth-1:0] cand_value,
    input  logic [cg_acq_pkg::CellPhaseWidth-1:0] cand_phase,
    input  logic [  cg_acq_pkg::CellBinWidth-1:0] cand_bin,
    input  logic [                           2:0] cand_read,
    output logic                                  cand_read_valid,
    output logic [cg_acq_pkg::CellValueWidth-1:0] cand_read_value,
    output logic [cg_acq_pkg::CellPhaseWidth-1:0] cand_read_phase,
    output logic [  cg_acq_pkg::CellBinWidth-1:0] cand_read_bin,

    // Window mixer into the FFT and the spectrum scaler after it
    input  logic                                 mix_start,
    input  logic [  cg_acq_pkg::WindowWidth-1:0] mix_window,
    input  logic [                         31:0] mix_frequency,
    input  logic                                 mix_energy_only,
    output logic                                 mix_busy,
    output logic                                 mix_valid,
    output logic [   cg_acq_pkg::FftInWidth-1:0] mix_re,
    output logic [   cg_acq_pkg::FftInWidth-1:0] mix_im,
    output logic                                 mix_exponent_valid,
    output logic [cg_acq_pkg::ExponentWidth-1:0] mix_exponent,
    input  logic [cg_acq_pkg::ExponentWidth-1:0] store_exponent,
    output logic                                 store_valid,
    output logic [cg_acq_pkg::SpectrumWidth-1:0] store_re,
    output logic [cg_acq_pkg::SpectrumWidth-1:0] store_im,

    // Product sum
    input  logic                                corr_valid,
    input  logic [                         3:0] corr_lane_on,
    input  logic [                        31:0] corr_signal_re,
    input  logic [                        31:0] corr_signal_im,
    input  logic [                        31:0] corr_code_re,
    input  logic [                        31:0] corr_code_im,
    input  logic [                        63:0] corr_cosine,
    input  logic [                        63:0] corr_sine,
    input  logic [                        15:0] corr_shift,
    input  logic                                corr_partial_on,
    input  logic [cg_acq_pkg::PartialWidth-1:0] corr_partial_re,
    input  logic [cg_acq_pkg::PartialWidth-1:0] corr_partial_im,
    output logic                                corr_out_valid,
    output logic [cg_acq_pkg::PartialWidth-1:0] corr_out_partial_re,
    output logic [cg_acq_pkg::PartialWidth-1:0] corr_out_partial_im,
    output logic [                        15:0] corr_out_re,
    output logic [                        15:0] corr_out_im,

    // Non-coherent row
    input  logic        pow_clear,
    input  logic        pow_first,
    input  logic        pow_last,
    input  logic [15:0] pow_offset,
    input  logic [15:0] pow_period,
    input  logic [ 6:0] pow_bin,
    input  logic        pow_valid,
    input  logic [12:0] pow_lag,
    input  logic [23:0] pow_re,
    input  logic [23:0] pow_im,
    output logic        pow_cell_valid,
    output logic [31:0] pow_cell_value,
    output logic [15:0] pow_cell_phase,
    output logic [ 6:0] pow_cell_bin,
    output logic [51:0] pow_noise,
    output logic        pow_idle,

    // Detection test
    input  logic        det_start,
    input  logic [31:0] det_value,
    input  logic [21:0] det_cells,
    input  logic [15:0] det_cfar,
    input  logic [51:0] det_noise,
    output logic        det_done,
    output logic        det_detected
);

  logic                                                    sample_valid;
  logic signed            [cg_acq_pkg::SnapSampleBits-1:0] sample_i;
  logic signed            [cg_acq_pkg::SnapSampleBits-1:0] sample_q;

  cg_pkg::cg_acq_rd_req_t                                  code_req;
  logic                   [   cg_acq_pkg::CandEntries-1:0] cand_entry_valid;
  cg_acq_pkg::cell_t      [   cg_acq_pkg::CandEntries-1:0] cand_entry;
  logic                                                    fft_ready;
  logic                                                    mix_read;
  logic                   [  cg_acq_pkg::SnapRowWidth-1:0] mix_read_row;
  cg_acq_pkg::cell_t                                       pow_cell;

  cg_acq_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (mix_busy ? mix_valid : valid_i),
      .ready_o  (fft_ready),
      .inverse_i(mix_busy ? 1'b0 : inverse_i),
      .re_i     (mix_busy ? mix_re : re_i),
      .im_i     (mix_busy ? mix_im : im_i),
      .valid_o  (valid_o),
      .inverse_o(inverse_o),
      .bin_o    (bin_o),
      .re_o     (re_o),
      .im_o     (im_o)
  );

  // Waive the gap flag, which the top-level tests check.
  // verilator lint_off PINCONNECTEMPTY
  cg_acq_decim #(
      .InWidth(12)
  ) u_decim (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (cap_in_valid),
      .in_index_i (cap_in_index),
      .in_i_i     (cap_in_i),
      .in_q_i     (cap_in_q),
      .arm_i      (cap_arm),
      .start_i    (cap_start),
      .length_i   (cap_length),
      .scale_i    (cap_scale),
      .busy_o     (cap_busy),
      .gap_o      (),
      .out_valid_o(sample_valid),
      .out_i_o    (sample_i),
      .out_q_o    (sample_q)
  );
  // verilator lint_on PINCONNECTEMPTY

  cg_acq_snap u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (cap_arm),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .written_o     (cap_written),
      .read_i        (cap_read || mix_read),
      .read_row_i    (mix_read ? mix_read_row : cap_read_row),
      .read_data_o   (cap_read_data)
  );


  cg_acq_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (code_start),
      .channel_i  (code_channel),
      .block_i    (code_block),
      .blank_i    (code_blank),
      .busy_o     (code_busy),
      .rd_req_o   (code_req),
      .rd_engine_o(code_rd_engine),
      .rd_rsp_i   ('{ready: code_rd_ready, valid: code_rsp_valid, data: code_rsp_data}),
      .valid_o    (code_valid),
      .ready_i    (code_ready),
      .sample_o   (code_sample),
      .last_o     (code_last)
  );

  assign code_rd_valid = code_req.valid;
  assign code_rd_slot  = code_req.slot;
  assign code_rd_word  = code_req.word;


  cg_acq_cand u_cand (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (cand_clear),
      .period_i     (cand_period),
      .cell_valid_i (cand_valid),
      .cell_i       ('{value: cand_value, phase: cand_phase, bin: cand_bin}),
      .entry_valid_o(cand_entry_valid),
      .entry_o      (cand_entry)
  );

  assign cand_read_valid = cand_entry_valid[cand_read];
  assign cand_read_value = cand_entry[cand_read].value;
  assign cand_read_phase = cand_entry[cand_read].phase;
  assign cand_read_bin = cand_entry[cand_read].bin;


  assign ready_o = fft_ready && !mix_busy;

  cg_acq_mix u_mix (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_i         (mix_start),
      .window_i        (mix_window),
      .frequency_i     (mix_frequency),
      .energy_only_i   (mix_energy_only),
      .busy_o          (mix_busy),
      .read_o          (mix_read),
      .read_row_o      (mix_read_row),
      .read_data_i     (cap_read_data),
      .valid_o         (mix_valid),
      .ready_i         (fft_ready),
      .re_o            (mix_re),
      .im_o            (mix_im),
      .last_o          (),
      .exponent_valid_o(mix_exponent_valid),
      .exponent_o      (mix_exponent)
  );

  cg_acq_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (valid_o),
      .exponent_i(store_exponent),
      .re_i      (re_o),
      .im_i      (im_o),
      .valid_o   (store_valid),
      .re_o      (store_re),
      .im_o      (store_im)
  );

  cg_acq_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (corr_valid),
      .lane_on_i   (corr_lane_on),
      .signal_re_i (corr_signal_re),
      .signal_im_i (corr_signal_im),
      .code_re_i   (corr_code_re),
      .code_im_i   (corr_code_im),
      .cosine_i    (corr_cosine),
      .sine_i      (corr_sine),
      .shift_i     (corr_shift),
      .partial_on_i(corr_partial_on),
      .partial_re_i(corr_partial_re),
      .partial_im_i(corr_partial_im),
      .valid_o     (corr_out_valid),
      .partial_re_o(corr_out_partial_re),
      .partial_im_o(corr_out_partial_im),
      .sum_re_o    (corr_out_re),
      .sum_im_o    (corr_out_im)
  );


  cg_acq_power u_power (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (pow_clear),
      .first_i     (pow_first),
      .last_i      (pow_last),
      .offset_i    (pow_offset),
      .period_i    (pow_period),
      .bin_i       (pow_bin),
      .valid_i     (pow_valid),
      .lag_i       (pow_lag),
      .re_i        (pow_re),
      .im_i        (pow_im),
      .cell_valid_o(pow_cell_valid),
      .cell_o      (pow_cell),
      .noise_o     (pow_noise),
      .idle_o      (pow_idle)
  );

  assign pow_cell_value = pow_cell.value;
  assign pow_cell_phase = pow_cell.phase;
  assign pow_cell_bin   = pow_cell.bin;

  cg_acq_detect u_detect (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (det_start),
      .value_i   (det_value),
      .cells_i   (det_cells),
      .cfar_i    (det_cfar),
      .noise_i   (det_noise),
      .done_o    (det_done),
      .detected_o(det_detected)
  );

endmodule
