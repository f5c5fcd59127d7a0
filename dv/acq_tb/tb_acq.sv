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
    input  logic signed [                            7:0] cap_in_i,
    input  logic signed [                            7:0] cap_in_q,
    input  logic                                          cap_arm,
    input  logic        [        cg_pkg::SampleWidth-1:0] cap_start,
    input  logic        [   cg_acq_pkg::SnapIndexWidth:0] cap_length,
    input  logic        [cg_acq_pkg::DecimScaleWidth-1:0] cap_scale,
    output logic                                          cap_busy,
    output logic        [   cg_acq_pkg::SnapIndexWidth:0] cap_written,
    input  logic                                          cap_read,
    input  logic        [   cg_acq_pkg::SnapRowWidth-1:0] cap_read_row,
    output logic        [  cg_acq_pkg::SnapWordWidth-1:0] cap_read_data
);

  logic                                         sample_valid;
  logic signed [cg_acq_pkg::SnapSampleBits-1:0] sample_i;
  logic signed [cg_acq_pkg::SnapSampleBits-1:0] sample_q;

  cg_acq_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (valid_i),
      .ready_o  (ready_o),
      .inverse_i(inverse_i),
      .re_i     (re_i),
      .im_i     (im_i),
      .valid_o  (valid_o),
      .inverse_o(inverse_o),
      .bin_o    (bin_o),
      .re_o     (re_o),
      .im_o     (im_o)
  );

  cg_acq_decim #(
      .InWidth(8)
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
      .out_valid_o(sample_valid),
      .out_i_o    (sample_i),
      .out_q_o    (sample_q)
  );

  cg_acq_snap u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (cap_arm),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .written_o     (cap_written),
      .read_i        (cap_read),
      .read_row_i    (cap_read_row),
      .read_data_o   (cap_read_data)
  );

endmodule
