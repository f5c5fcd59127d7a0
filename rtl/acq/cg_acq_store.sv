// Acquisition spectrum scaler

module cg_acq_store #(
    localparam int unsigned InWidth       = cg_acq_pkg::FftOutWidth,
    localparam int unsigned OutWidth      = cg_acq_pkg::SpectrumWidth,
    localparam int unsigned ExponentWidth = cg_acq_pkg::ExponentWidth
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            valid_i,
    input  logic        [ExponentWidth-1:0] exponent_i,
    input  logic signed [      InWidth-1:0] re_i,
    input  logic signed [      InWidth-1:0] im_i,
    output logic                            valid_o,
    output logic signed [     OutWidth-1:0] re_o,
    output logic signed [     OutWidth-1:0] im_o
);

  localparam int unsigned Limit = cg_acq_pkg::SpectrumLimit;

  logic                    rounded_valid_q;
  logic signed [InWidth:0] re_q;
  logic signed [InWidth:0] im_q;

  // Round half up at the exponent
  function automatic logic signed [InWidth:0] scale(logic signed [InWidth-1:0] value,
                                                    logic [ExponentWidth-1:0] exponent);
    logic signed [InWidth:0] bias;
    bias = (exponent == '0) ? '0 : (InWidth + 1)'(1) <<< (exponent - 1'b1);
    return ((InWidth + 1)'(value) + bias) >>> exponent;
  endfunction

  // Saturate to the 8-bit rail, never -128
  function automatic logic signed [OutWidth-1:0] limit(logic signed [InWidth:0] value);
    if (value > $signed((InWidth + 1)'(Limit))) return OutWidth'(Limit);
    if (value < -$signed((InWidth + 1)'(Limit))) return -OutWidth'(Limit);
    return OutWidth'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rounded_valid_q <= 1'b0;
      valid_o         <= 1'b0;
    end else begin
      rounded_valid_q <= valid_i;
      valid_o         <= rounded_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    re_q <= scale(re_i, exponent_i);
    im_q <= scale(im_i, exponent_i);
    re_o <= limit(re_q);
    im_o <= limit(im_q);
  end

endmodule
