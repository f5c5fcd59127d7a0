// Four-bit requantizer

module cg_fe_requant #(
    parameter type sample_t = cg_pkg::cg_sample_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              valid_i,
    input  logic signed [cg_pkg::AdcBits-1:0] i_i,
    input  logic signed [cg_pkg::AdcBits-1:0] q_i,
    input  logic        [                7:0] scale_i,
    output sample_t                           sample_o,
    output logic                              busy_o
);

  localparam int AdcBits = cg_pkg::AdcBits;
  localparam int ScaleBits = 8;
  localparam int ProductBits = AdcBits + ScaleBits + 1;
  localparam int ShiftBits = 8;
  localparam int LevelBits = ProductBits - ShiftBits;
  localparam int SampleBits = cg_pkg::SampleBits;
  localparam int MaxLevel = 7;

  typedef logic signed [ProductBits-1:0] product_t;
  typedef logic signed [LevelBits-1:0] level_t;
  typedef logic signed [SampleBits-1:0] out_t;

  localparam product_t Round = product_t'(128);

  product_t prod_i_q;
  product_t prod_q_q;
  logic     prod_valid_q;
  sample_t  sample_q;

  function automatic out_t clamp_level(product_t product);
    level_t level;
    level = level_t'((product + Round) >>> ShiftBits);
    if (level > level_t'(MaxLevel)) begin
      return out_t'(MaxLevel);
    end else if (level < -level_t'(MaxLevel)) begin
      return -out_t'(MaxLevel);
    end
    return out_t'(level);
  endfunction

  // Multiply by the scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_i_q     <= '0;
      prod_q_q     <= '0;
    end else begin
      prod_valid_q <= valid_i;
      if (valid_i) begin
        prod_i_q <= product_t'(i_i) * product_t'({1'b0, scale_i});
        prod_q_q <= product_t'(q_i) * product_t'({1'b0, scale_i});
      end
    end
  end

  // Round, shift and clamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else begin
      sample_q.valid <= prod_valid_q;
      if (prod_valid_q) begin
        sample_q.i <= clamp_level(prod_i_q);
        sample_q.q <= clamp_level(prod_q_q);
      end
    end
  end

  assign sample_o = sample_q;
  assign busy_o   = valid_i | prod_valid_q | sample_q.valid;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Stay inside -7 to 7
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_q.valid |-> sample_q.i != out_t'(-8) && sample_q.q != out_t'(-8))
  else $error("requantized sample out of range");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
