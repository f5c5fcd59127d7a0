// Acquisition decimator

module cg_acq_decim #(
    parameter  int unsigned InWidth     = 12,
    localparam int unsigned IndexWidth  = cg_pkg::SampleWidth,
    localparam int unsigned ScaleWidth  = cg_acq_pkg::DecimScaleWidth,
    localparam int unsigned SampleBits  = cg_acq_pkg::SnapSampleBits,
    localparam int unsigned LengthWidth = cg_acq_pkg::SnapIndexWidth + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid_i,
    input  logic        [ IndexWidth-1:0] in_index_i,
    input  logic signed [    InWidth-1:0] in_i_i,
    input  logic signed [    InWidth-1:0] in_q_i,
    input  logic                          arm_i,
    input  logic        [ IndexWidth-1:0] start_i,
    input  logic        [LengthWidth-1:0] length_i,
    input  logic        [ ScaleWidth-1:0] scale_i,
    output logic                          busy_o,
    output logic                          gap_o,
    output logic                          out_valid_o,
    output logic signed [ SampleBits-1:0] out_i_o,
    output logic signed [ SampleBits-1:0] out_q_o
);

  logic                      load;
  logic                      shift;
  logic signed [InWidth-1:0] tap_i;
  logic signed [InWidth-1:0] tap_q;
  logic signed [InWidth-1:0] front_even_i;
  logic signed [InWidth-1:0] front_even_q;
  logic signed [InWidth-1:0] front_odd_i;
  logic signed [InWidth-1:0] front_odd_q;
  logic signed [InWidth-1:0] back_even_i;
  logic signed [InWidth-1:0] back_even_q;
  logic signed [InWidth-1:0] back_odd_i;
  logic signed [InWidth-1:0] back_odd_q;
  logic signed [InWidth-1:0] center_i;
  logic signed [InWidth-1:0] center_q;

  // Taps 0 to 100 and the front of the folded window
  cg_acq_decim_front #(
      .InWidth(InWidth)
  ) u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid_i(in_valid_i),
      .in_i_i    (in_i_i),
      .in_q_i    (in_q_i),
      .load_i    (load),
      .shift_i   (shift),
      .tap_i_o   (tap_i),
      .tap_q_o   (tap_q),
      .even_i_o  (front_even_i),
      .even_q_o  (front_even_q),
      .odd_i_o   (front_odd_i),
      .odd_q_o   (front_odd_q),
      .center_i_o(center_i),
      .center_q_o(center_q)
  );

  // Taps 101 to 200 and the back of the folded window
  cg_acq_decim_back #(
      .InWidth(InWidth)
  ) u_back (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid_i(in_valid_i),
      .in_i_i    (tap_i),
      .in_q_i    (tap_q),
      .load_i    (load),
      .shift_i   (shift),
      .even_i_o  (back_even_i),
      .even_q_o  (back_even_q),
      .odd_i_o   (back_odd_i),
      .odd_q_o   (back_odd_q)
  );

  // Window control, products, scaling and clamp
  cg_acq_decim_mac #(
      .InWidth(InWidth)
  ) u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid_i    (in_valid_i),
      .in_index_i    (in_index_i),
      .arm_i         (arm_i),
      .start_i       (start_i),
      .length_i      (length_i),
      .scale_i       (scale_i),
      .load_o        (load),
      .shift_o       (shift),
      .front_even_i_i(front_even_i),
      .front_even_q_i(front_even_q),
      .front_odd_i_i (front_odd_i),
      .front_odd_q_i (front_odd_q),
      .back_even_i_i (back_even_i),
      .back_even_q_i (back_even_q),
      .back_odd_i_i  (back_odd_i),
      .back_odd_q_i  (back_odd_q),
      .center_i_i    (center_i),
      .center_q_i    (center_q),
      .busy_o        (busy_o),
      .gap_o         (gap_o),
      .out_valid_o   (out_valid_o),
      .out_i_o       (out_i_o),
      .out_q_o       (out_q_o)
  );

endmodule
