// FFT butterfly stage

module cg_acq_fft_bf #(
    parameter int unsigned Delay         = 4,
    parameter int unsigned InWidth       = 16,
    parameter int unsigned OutWidth      = 17,
    parameter int unsigned Shift         = 0,
    parameter bit          Rotate        = 1'b0,
    parameter int unsigned StartPosition = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  step_i,
    input  logic                  restart_i,
    input  logic                  inverse_i,
    input  logic [ 2*InWidth-1:0] data_i,
    output logic                  inverse_o,
    output logic [2*OutWidth-1:0] data_o
);

  localparam int unsigned PositionWidth = cg_acq_pkg::FftLog;
  localparam int unsigned DelayLog = $clog2(Delay);
  localparam int unsigned SumWidth = InWidth + 1;
  localparam int unsigned StoreWidth = (InWidth > OutWidth) ? InWidth : OutWidth;

  if (SumWidth - Shift > OutWidth) begin : gen_narrow
    $error(
        "cg_acq_fft_bf: %0d-bit sums shifted by %0d do not fit %0d bits", SumWidth, Shift, OutWidth
    );
  end

  logic        [PositionWidth-1:0] position_q;
  logic                            second_half;
  logic                            rotate_now;
  logic                            inverse_q;
  logic signed [      InWidth-1:0] in_re;
  logic signed [      InWidth-1:0] in_im;
  logic signed [     SumWidth-1:0] turned_re;
  logic signed [     SumWidth-1:0] turned_im;
  logic signed [   StoreWidth-1:0] held_re;
  logic signed [   StoreWidth-1:0] held_im;
  logic signed [     SumWidth-1:0] sum_re;
  logic signed [     SumWidth-1:0] sum_im;
  logic signed [     SumWidth-1:0] diff_re;
  logic signed [     SumWidth-1:0] diff_im;
  logic signed [     OutWidth-1:0] sum_out_re;
  logic signed [     OutWidth-1:0] sum_out_im;
  logic signed [     OutWidth-1:0] diff_out_re;
  logic signed [     OutWidth-1:0] diff_out_im;
  logic        [ 2*StoreWidth-1:0] line_in;
  logic        [ 2*StoreWidth-1:0] line_out;

  // Count the frame position at the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= PositionWidth'(StartPosition);
      inverse_q  <= 1'b0;
    end else if (restart_i) begin
      position_q <= PositionWidth'(StartPosition);
    end else if (step_i) begin
      position_q <= position_q + 1'b1;
      if (position_q == '0) begin
        inverse_q <= inverse_i;
      end
    end
  end

  // Take the direction of a frame on its first sample
  logic frame_inverse;
  assign frame_inverse = (position_q == '0) ? inverse_i : inverse_q;

  assign second_half   = position_q[DelayLog];
  if (Rotate) begin : gen_rotate
    assign rotate_now = position_q[DelayLog] && position_q[DelayLog+1];
  end else begin : gen_plain
    assign rotate_now = 1'b0;
  end

  // Turn the input by -j, or by +j in an inverse frame
  assign in_re = $signed(data_i[2*InWidth-1:InWidth]);
  assign in_im = $signed(data_i[InWidth-1:0]);
  always_comb begin
    turned_re = SumWidth'(in_re);
    turned_im = SumWidth'(in_im);
    if (rotate_now) begin
      if (frame_inverse) begin
        turned_re = -SumWidth'(in_im);
        turned_im = SumWidth'(in_re);
      end else begin
        turned_re = SumWidth'(in_im);
        turned_im = -SumWidth'(in_re);
      end
    end
  end

  // Add and subtract against the held sample
  assign held_re = $signed(line_out[2*StoreWidth-1:StoreWidth]);
  assign held_im = $signed(line_out[StoreWidth-1:0]);
  assign sum_re = SumWidth'(held_re) + turned_re;
  assign sum_im = SumWidth'(held_im) + turned_im;
  assign diff_re = SumWidth'(held_re) - turned_re;
  assign diff_im = SumWidth'(held_im) - turned_im;

  // Scale the results
  assign sum_out_re = OutWidth'(cg_acq_pkg::fft_round(48'(sum_re), Shift));
  assign sum_out_im = OutWidth'(cg_acq_pkg::fft_round(48'(sum_im), Shift));
  assign diff_out_re = OutWidth'(cg_acq_pkg::fft_round(48'(diff_re), Shift));
  assign diff_out_im = OutWidth'(cg_acq_pkg::fft_round(48'(diff_im), Shift));

  // Store the input in the first half and the difference in the second
  assign line_in = second_half ? {StoreWidth'(diff_out_re), StoreWidth'(diff_out_im)} :
      {StoreWidth'(in_re), StoreWidth'(in_im)};

  cg_acq_fft_delay #(
      .Depth(Delay),
      .Width(2 * StoreWidth)
  ) u_line (
      .clk   (clk),
      .rst_n (rst_n),
      .step_i(step_i),
      .data_i(line_in),
      .data_o(line_out)
  );

  // Register the output
  always_ff @(posedge clk) begin
    if (step_i) begin
      data_o <= second_half ? {sum_out_re, sum_out_im} : {OutWidth'(held_re), OutWidth'(held_im)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_o <= 1'b0;
    end else if (step_i) begin
      inverse_o <= frame_inverse;
    end
  end

endmodule
