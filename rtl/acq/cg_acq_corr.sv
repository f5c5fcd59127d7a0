// Acquisition product sum

module cg_acq_corr #(
    localparam int unsigned Lanes         = cg_acq_pkg::CorrLanes,
    localparam int unsigned SpecWidth     = cg_acq_pkg::SpectrumWidth,
    localparam int unsigned TwiddleWidth  = cg_acq_twiddle_pkg::TwiddleWidth,
    localparam int unsigned ExponentWidth = cg_acq_pkg::ExponentWidth,
    localparam int unsigned PartialWidth  = cg_acq_pkg::PartialWidth,
    localparam int unsigned SumWidth      = cg_acq_pkg::FftInWidth
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       valid_i,
    input  logic [       Lanes-1:0]                    lane_on_i,
    input  logic [       Lanes-1:0][    SpecWidth-1:0] signal_re_i,
    input  logic [       Lanes-1:0][    SpecWidth-1:0] signal_im_i,
    input  logic [       Lanes-1:0][    SpecWidth-1:0] code_re_i,
    input  logic [       Lanes-1:0][    SpecWidth-1:0] code_im_i,
    input  logic [       Lanes-1:0][ TwiddleWidth-1:0] cosine_i,
    input  logic [       Lanes-1:0][ TwiddleWidth-1:0] sine_i,
    input  logic [       Lanes-1:0][ExponentWidth-1:0] shift_i,
    input  logic                                       partial_on_i,
    input  logic [PartialWidth-1:0]                    partial_re_i,
    input  logic [PartialWidth-1:0]                    partial_im_i,
    output logic                                       valid_o,
    output logic [PartialWidth-1:0]                    partial_re_o,
    output logic [PartialWidth-1:0]                    partial_im_o,
    output logic [    SumWidth-1:0]                    sum_re_o,
    output logic [    SumWidth-1:0]                    sum_im_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned ByteProduct = 2 * SpecWidth;
  localparam int unsigned ProductWidth = 2 * SpecWidth + 1;
  localparam int unsigned TurnWidth = ProductWidth + TwiddleWidth;
  localparam int unsigned RoundWidth = TurnWidth + 1;
  localparam int unsigned BaseShift = cg_acq_pkg::FftTwiddleShift;

  logic        [      Stages-1:0]                                      valid_q;
  logic        [             4:0][PartialWidth-1:0]                    partial_re_q;
  logic        [             4:0][PartialWidth-1:0]                    partial_im_q;
  logic        [             4:0]                                      partial_on_q;
  logic signed [       Lanes-1:0][ ByteProduct-1:0]                    rr_q;
  logic signed [       Lanes-1:0][ ByteProduct-1:0]                    ii_q;
  logic signed [       Lanes-1:0][ ByteProduct-1:0]                    ir_q;
  logic signed [       Lanes-1:0][ ByteProduct-1:0]                    ri_q;
  logic signed [       Lanes-1:0][ProductWidth-1:0]                    product_re_q;
  logic signed [       Lanes-1:0][ProductWidth-1:0]                    product_im_q;
  logic signed [       Lanes-1:0][   TurnWidth-1:0]                    re_cos_q;
  logic signed [       Lanes-1:0][   TurnWidth-1:0]                    im_sin_q;
  logic signed [       Lanes-1:0][   TurnWidth-1:0]                    im_cos_q;
  logic signed [       Lanes-1:0][   TurnWidth-1:0]                    re_sin_q;
  logic signed [       Lanes-1:0][  RoundWidth-1:0]                    round_re_q;
  logic signed [       Lanes-1:0][  RoundWidth-1:0]                    round_im_q;
  logic signed [       Lanes-1:0][PartialWidth-1:0]                    turned_re_q;
  logic signed [       Lanes-1:0][PartialWidth-1:0]                    turned_im_q;
  logic        [             3:0][       Lanes-1:0]                    lane_on_q;
  logic        [             1:0][       Lanes-1:0][ TwiddleWidth-1:0] cosine_q;
  logic        [             1:0][       Lanes-1:0][ TwiddleWidth-1:0] sine_q;
  logic        [             3:0][       Lanes-1:0][ExponentWidth-1:0] shift_q;
  logic signed [PartialWidth-1:0]                                      total_re;
  logic signed [PartialWidth-1:0]                                      total_im;

  // Carry the controls down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk) begin
    partial_re_q <= {partial_re_q[3:0], partial_re_i};
    partial_im_q <= {partial_im_q[3:0], partial_im_i};
    partial_on_q <= {partial_on_q[3:0], partial_on_i};
    lane_on_q    <= {lane_on_q[2:0], lane_on_i};
    cosine_q     <= {cosine_q[0], cosine_i};
    sine_q       <= {sine_q[0], sine_i};
    shift_q      <= {shift_q[2:0], shift_i};
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    // Multiply the signal by the conjugate code
    always_ff @(posedge clk) begin
      rr_q[l] <= ByteProduct'($signed(signal_re_i[l]) * $signed(code_re_i[l]));
      ii_q[l] <= ByteProduct'($signed(signal_im_i[l]) * $signed(code_im_i[l]));
      ir_q[l] <= ByteProduct'($signed(signal_im_i[l]) * $signed(code_re_i[l]));
      ri_q[l] <= ByteProduct'($signed(signal_re_i[l]) * $signed(code_im_i[l]));
    end

    always_ff @(posedge clk) begin
      product_re_q[l] <= ProductWidth'($signed(rr_q[l])) + ProductWidth'($signed(ii_q[l]));
      product_im_q[l] <= ProductWidth'($signed(ir_q[l])) - ProductWidth'($signed(ri_q[l]));
    end

    // Turn by the window phase
    always_ff @(posedge clk) begin
      re_cos_q[l] <= TurnWidth'($signed(product_re_q[l]) * $signed(cosine_q[1][l]));
      im_sin_q[l] <= TurnWidth'($signed(product_im_q[l]) * $signed(sine_q[1][l]));
      im_cos_q[l] <= TurnWidth'($signed(product_im_q[l]) * $signed(cosine_q[1][l]));
      re_sin_q[l] <= TurnWidth'($signed(product_re_q[l]) * $signed(sine_q[1][l]));
    end

    // Add the rounding bias of the window's shift
    logic signed [RoundWidth-1:0] bias;
    assign bias = RoundWidth'(1) <<< (BaseShift - 1 + 32'(shift_q[2][l]));

    always_ff @(posedge clk) begin
      round_re_q[l] <= RoundWidth'($signed(re_cos_q[l])) + RoundWidth'($signed(im_sin_q[l])) + bias;
      round_im_q[l] <= RoundWidth'($signed(im_cos_q[l])) - RoundWidth'($signed(re_sin_q[l])) + bias;
    end

    // Shift to the scale of the search
    always_ff @(posedge clk) begin
      if (lane_on_q[3][l]) begin
        turned_re_q[l] <= PartialWidth'($signed(
            round_re_q[l]
        ) >>> (BaseShift + 32'(shift_q[3][l])));
        turned_im_q[l] <= PartialWidth'($signed(
            round_im_q[l]
        ) >>> (BaseShift + 32'(shift_q[3][l])));
      end else begin
        turned_re_q[l] <= '0;
        turned_im_q[l] <= '0;
      end
    end
  end

  // Add the lanes and the partial sum
  always_comb begin
    total_re = partial_on_q[4] ? $signed(partial_re_q[4]) : '0;
    total_im = partial_on_q[4] ? $signed(partial_im_q[4]) : '0;
    for (int l = 0; l < Lanes; l++) begin
      total_re = total_re + $signed(turned_re_q[l]);
      total_im = total_im + $signed(turned_im_q[l]);
    end
  end

  always_ff @(posedge clk) begin
    partial_re_o <= total_re;
    partial_im_o <= total_im;
    sum_re_o <= SumWidth'(cg_acq_pkg::saturate(48'(total_re), SumWidth));
    sum_im_o <= SumWidth'(cg_acq_pkg::saturate(48'(total_im), SumWidth));
  end

  assign valid_o = valid_q[Stages-1];

endmodule
