// Four-bit requantizer

module cg_fe_requant #(
    parameter type sample_t = cg_pkg::cg_sample_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  cg_pkg::cg_fe_word_t        word_i,
    input  logic                       round_sym_i,
    input  logic                       bypass_i,
    input  logic                [ 7:0] scale_i,
    input  logic                       clip_clear_i,
    output sample_t                    sample_o,
    output logic                       commit_o,
    output logic                       scaled_valid_o,
    output logic                       scaled_commit_o,
    output logic signed         [19:0] scaled_i_o,
    output logic signed         [19:0] scaled_q_o,
    output logic                [31:0] clips_o,
    output logic                       busy_o
);

  localparam int WordBits = cg_pkg::FeWordBits;
  localparam int ScaleBits = 8;
  localparam int ProductBits = WordBits + ScaleBits;
  localparam int StepShift = 12;
  localparam int LevelBits = ProductBits - StepShift + 1;
  localparam int SampleBits = cg_pkg::SampleBits;
  localparam int MaxLevel = 7;

  typedef logic signed [ProductBits-1:0] product_t;
  typedef logic signed [LevelBits-1:0] level_t;
  typedef logic signed [SampleBits-1:0] out_t;

  localparam product_t Half = product_t'(1 << (StepShift - 1));
  localparam logic [ScaleBits-1:0] UnitScale = 8'd16;

  logic                     round_sym_q;
  logic                     bypass_q;
  logic                     bypass_now;
  logic     [ScaleBits-1:0] scale_now;
  product_t                 prod_i_q;
  product_t                 prod_q_q;
  logic                     prod_valid_q;
  logic                     prod_commit_q;
  sample_t                  sample_q;
  logic                     commit_q;
  logic                     clip_i;
  logic                     clip_q;
  logic     [         31:0] clips_q;

  // Round half up, or half away from zero
  function automatic level_t to_level(product_t product, logic symmetric);
    logic [ProductBits-1:0] mag;
    if (!symmetric) begin
      return level_t'((ProductBits + 1)'(product) + (ProductBits + 1)'(Half) >>> StepShift);
    end
    mag = product[ProductBits-1] ? (ProductBits)'(-product) : (ProductBits)'(product);
    mag = (mag + (ProductBits)'(Half)) >> StepShift;
    return product[ProductBits-1] ? -level_t'(mag) : level_t'(mag);
  endfunction

  function automatic out_t clamp_level(level_t level);
    if (level > level_t'(MaxLevel)) begin
      return out_t'(MaxLevel);
    end else if (level < -level_t'(MaxLevel)) begin
      return -out_t'(MaxLevel);
    end
    return out_t'(level);
  endfunction

  function automatic logic clipped(level_t level);
    return (level > level_t'(MaxLevel)) || (level < -level_t'(MaxLevel));
  endfunction

  // Take the rounding and the bypass with a committed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_sym_q <= 1'b0;
      bypass_q    <= 1'b0;
    end else if (word_i.valid && word_i.commit) begin
      round_sym_q <= round_sym_i;
      bypass_q    <= bypass_i;
    end
  end

  // Fall back to the unit scale while bypassed
  assign bypass_now = word_i.commit ? bypass_i : bypass_q;
  assign scale_now  = bypass_now ? UnitScale : scale_i;

  // Multiply by the scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q  <= 1'b0;
      prod_commit_q <= 1'b0;
      prod_i_q      <= '0;
      prod_q_q      <= '0;
    end else begin
      prod_valid_q <= word_i.valid;
      if (word_i.valid) begin
        prod_commit_q <= word_i.commit;
        prod_i_q      <= product_t'(word_i.i) * product_t'({1'b0, scale_now});
        prod_q_q      <= product_t'(word_i.q) * product_t'({1'b0, scale_now});
      end
    end
  end

  // Round, shift and clamp
  assign clip_i = clipped(to_level(prod_i_q, round_sym_q | bypass_q));
  assign clip_q = clipped(to_level(prod_q_q, round_sym_q | bypass_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
      commit_q <= 1'b0;
      clips_q  <= '0;
    end else begin
      sample_q.valid <= prod_valid_q;
      commit_q       <= prod_valid_q & prod_commit_q;
      if (prod_valid_q) begin
        sample_q.i <= clamp_level(to_level(prod_i_q, round_sym_q | bypass_q));
        sample_q.q <= clamp_level(to_level(prod_q_q, round_sym_q | bypass_q));
      end
      if (clip_clear_i) begin
        clips_q <= '0;
      end else if (prod_valid_q && !bypass_q && (clip_i || clip_q) && clips_q != '1) begin
        clips_q <= clips_q + 32'd1;
      end
    end
  end

  assign sample_o        = sample_q;
  assign commit_o        = commit_q;
  assign scaled_valid_o  = prod_valid_q;
  assign scaled_commit_o = prod_commit_q;
  assign scaled_i_o      = prod_i_q;
  assign scaled_q_o      = prod_q_q;
  assign clips_o         = clips_q;
  assign busy_o          = word_i.valid | prod_valid_q | sample_q.valid;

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
