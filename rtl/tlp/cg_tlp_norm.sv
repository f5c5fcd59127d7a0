// Block normalization of a dump

module cg_tlp_norm #(
    localparam int NumTaps = cg_pkg::NumTaps,
    localparam int AccWidth = cg_pkg::AccWidth,
    localparam int NumRails = cg_tlp_pkg::NumRails,
    localparam int RailWidth = cg_tlp_pkg::RailWidth,
    localparam int ExponentWidth = cg_tlp_pkg::ExponentWidth
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               take_i,
    input  cg_pkg::cg_acc_t [      NumTaps-1:0]                acc_i,
    output logic            [ExponentWidth-1:0]                exponent_o,
    output logic            [     NumRails-1:0][RailWidth-1:0] rails_o
);

  localparam int NumValues = 2 * NumTaps;
  localparam int LengthWidth = $clog2(AccWidth + 1);

  logic [NumValues-1:0][AccWidth-1:0] values_q;
  logic [ExponentWidth-1:0] exponent_q;

  logic [NumValues-1:0][AccWidth-1:0] values;
  logic [AccWidth-1:0] magnitudes;
  logic [LengthWidth-1:0] bit_length;
  logic [ExponentWidth-1:0] exponent;

  // Order the rails as i then q of each tap
  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      values[2*tap]   = acc_i[tap].i;
      values[2*tap+1] = acc_i[tap].q;
    end
  end

  // Hold the dump until the next one
  // The schedule takes a dump at most once a frame, so the shift below reads these registers in the
  // second cycle without a copy.
  always_ff @(posedge clk) begin
    if (take_i) begin
      values_q <= values;
    end
  end

  // Find the shared exponent
  always_comb begin
    magnitudes = '0;
    for (int i = 0; i < NumValues; i++) begin
      magnitudes |= values_q[i][AccWidth-1] ? ~values_q[i] : values_q[i];
    end
    bit_length = '0;
    for (int i = 0; i < AccWidth; i++) begin
      if (magnitudes[i]) begin
        bit_length = LengthWidth'(i + 1);
      end
    end
    exponent = (bit_length > LengthWidth'(RailWidth - 1)) ?
        ExponentWidth'(bit_length - LengthWidth'(RailWidth - 1)) : '0;
  end

  always_ff @(posedge clk) begin
    exponent_q <= exponent;
  end

  // Shift the pilot rails
  always_comb begin
    for (int i = 0; i < NumRails; i++) begin
      rails_o[i] = RailWidth'($signed(values_q[i]) >>> exponent_q);
    end
  end

  assign exponent_o = exponent_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Known take
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(take_i))
  else $error("tlp norm: unknown take");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
