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

  logic        [          1:0] sector;
  logic signed [TrigWidth-1:0] cos_magnitude;
  logic signed [TrigWidth-1:0] sin_magnitude;
  logic signed [TrigWidth-1:0] cos_value;
  logic signed [TrigWidth-1:0] sin_value;
  logic signed [WipeWidth-1:0] i_cos;
  logic signed [WipeWidth-1:0] q_sin;
  logic signed [WipeWidth-1:0] q_cos;
  logic signed [WipeWidth-1:0] i_sin;

  // Look up round(3 cos) and round(3 sin) at the sector centre
  // The magnitudes repeat every half cycle and are mirrored within it, and the signs follow the
  // quadrant. Folding the table this way keeps synthesis from inferring a ROM.
  assign sector = phase_i[2] ? ~phase_i[1:0] : phase_i[1:0];
  assign cos_magnitude = sector == 2'd0 ? 3'sd3 : (sector == 2'd3 ? 3'sd1 : 3'sd2);
  assign sin_magnitude = sector == 2'd0 ? 3'sd1 : (sector == 2'd3 ? 3'sd3 : 3'sd2);
  assign cos_value = (phase_i[3] ^ phase_i[2]) ? -cos_magnitude : cos_magnitude;
  assign sin_value = phase_i[3] ? -sin_magnitude : sin_magnitude;

  // Rotate the sample by the negative carrier phase
  assign i_cos = WipeWidth'(i_i) * WipeWidth'(cos_value);
  assign q_sin = WipeWidth'(q_i) * WipeWidth'(sin_value);
  assign q_cos = WipeWidth'(q_i) * WipeWidth'(cos_value);
  assign i_sin = WipeWidth'(i_i) * WipeWidth'(sin_value);

  assign wipe_o.i = i_cos + q_sin;
  assign wipe_o.q = q_cos - i_sin;

endmodule
