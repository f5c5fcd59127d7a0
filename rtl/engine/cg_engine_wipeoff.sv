// Carrier wipeoff

module cg_engine_wipeoff #(
    localparam int SampleBits = cg_pkg::SampleBits,
    localparam int TableWidth = 4
) (
    input  logic                    [TableWidth-1:0] phase_i,
    input  logic signed             [SampleBits-1:0] i_i,
    input  logic signed             [SampleBits-1:0] q_i,
    output cg_engine_pkg::cg_wipe_t                  wipe_o
);

  localparam int TrigWidth = 3;
  localparam int WipeWidth = cg_engine_pkg::WipeWidth;

  logic signed [TrigWidth-1:0] cos_value;
  logic signed [TrigWidth-1:0] sin_value;
  logic signed [WipeWidth-1:0] i_cos;
  logic signed [WipeWidth-1:0] q_sin;
  logic signed [WipeWidth-1:0] q_cos;
  logic signed [WipeWidth-1:0] i_sin;

  // Look up round(3 cos) and round(3 sin) at the sector centre
  always_comb begin
    unique case (phase_i)
      4'd0: begin
        cos_value = 3'sd3;
        sin_value = 3'sd1;
      end
      4'd1, 4'd2: begin
        cos_value = 3'sd2;
        sin_value = 3'sd2;
      end
      4'd3: begin
        cos_value = 3'sd1;
        sin_value = 3'sd3;
      end
      4'd4: begin
        cos_value = -3'sd1;
        sin_value = 3'sd3;
      end
      4'd5, 4'd6: begin
        cos_value = -3'sd2;
        sin_value = 3'sd2;
      end
      4'd7: begin
        cos_value = -3'sd3;
        sin_value = 3'sd1;
      end
      4'd8: begin
        cos_value = -3'sd3;
        sin_value = -3'sd1;
      end
      4'd9, 4'd10: begin
        cos_value = -3'sd2;
        sin_value = -3'sd2;
      end
      4'd11: begin
        cos_value = -3'sd1;
        sin_value = -3'sd3;
      end
      4'd12: begin
        cos_value = 3'sd1;
        sin_value = -3'sd3;
      end
      4'd13, 4'd14: begin
        cos_value = 3'sd2;
        sin_value = -3'sd2;
      end
      default: begin
        cos_value = 3'sd3;
        sin_value = -3'sd1;
      end
    endcase
  end

  // Rotate the sample by the negative carrier phase
  assign i_cos = WipeWidth'(i_i) * WipeWidth'(cos_value);
  assign q_sin = WipeWidth'(q_i) * WipeWidth'(sin_value);
  assign q_cos = WipeWidth'(q_i) * WipeWidth'(cos_value);
  assign i_sin = WipeWidth'(i_i) * WipeWidth'(sin_value);

  assign wipe_o.i = i_cos + q_sin;
  assign wipe_o.q = q_cos - i_sin;

endmodule
