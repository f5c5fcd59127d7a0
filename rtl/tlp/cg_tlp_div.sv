// Pipelined normalizing divider

module cg_tlp_div #(
    localparam int DataWidth = cg_tlp_pkg::DataWidth,
    localparam int QuotientWidth = cg_tlp_pkg::CodeErrorWidth,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int RegAddrWidth = cg_tlp_pkg::RegAddrWidth
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            valid_i,
    input  logic        [ ContextWidth-1:0] context_i,
    input  logic        [ RegAddrWidth-1:0] dst_i,
    input  logic signed [    DataWidth-1:0] numer_i,
    input  logic signed [    DataWidth-1:0] denom_i,
    output logic                            wr_valid_o,
    output logic        [ ContextWidth-1:0] wr_context_o,
    output logic        [ RegAddrWidth-1:0] wr_dst_o,
    output logic signed [QuotientWidth-1:0] wr_data_o
);

  localparam int NumerWidth = cg_tlp_pkg::NumerWidth;
  localparam int DenomWidth = cg_tlp_pkg::DenomWidth;
  localparam int MantWidth = NumerWidth;
  localparam int LengthWidth = $clog2(MantWidth + 1);
  localparam int RemWidth = MantWidth + 1;
  localparam int NumSteps = QuotientWidth;
  localparam int ShiftWidth = $clog2(QuotientWidth + 1);
  localparam logic [QuotientWidth-1:0] PositiveLimit = {1'b0, {(QuotientWidth - 1) {1'b1}}};
  localparam logic [QuotientWidth-1:0] NegativeLimit = {1'b1, {(QuotientWidth - 1) {1'b0}}};

  typedef struct packed {
    logic valid;
    logic [ContextWidth-1:0] context_index;
    logic [RegAddrWidth-1:0] dst;
  } tag_t;

  // Quotient state between the steps
  typedef struct packed {
    logic negative;
    logic zero;
    logic overflow;
    logic [ShiftWidth-1:0] shift;
    logic [MantWidth-1:0] denom;
    logic [MantWidth-1:0] remainder;
    logic [QuotientWidth-1:0] quotient;
  } step_t;

  tag_t input_tag_q;
  logic signed [NumerWidth-1:0] numer_q;
  logic [DenomWidth-1:0] denom_q;

  tag_t magnitude_tag_q;
  logic magnitude_negative_q;
  logic [NumerWidth-1:0] magnitude_q;
  logic [DenomWidth-1:0] magnitude_denom_q;
  logic [LengthWidth-1:0] denom_length_q;

  tag_t [NumSteps:0] step_tag_q;
  step_t [NumSteps:0] step_q;

  tag_t result_tag_q;
  logic [QuotientWidth-1:0] result_q;

  logic [LengthWidth-1:0] numer_length;
  logic signed [LengthWidth+1:0] back_shift;
  step_t normalized;
  logic [QuotientWidth-1:0] quotient;
  logic [QuotientWidth-1:0] result;

  // Count the significant bits of a value
  function automatic logic [LengthWidth-1:0] bit_length(input logic [MantWidth-1:0] value);
    logic [LengthWidth-1:0] length;
    length = '0;
    for (int i = 0; i < MantWidth; i++) begin
      if (value[i]) begin
        length = LengthWidth'(i + 1);
      end
    end
    return length;
  endfunction

  // Develop one quotient bit
  // The mantissas share their top bit, so the first bit compares them unshifted and every later
  // bit doubles the remainder first.
  function automatic step_t divide_step(input step_t value, input int index);
    step_t next;
    logic [RemWidth-1:0] trial;
    next = value;
    trial = (index == 0) ? {1'b0, value.remainder} : {value.remainder, 1'b0};
    next.quotient = {value.quotient[QuotientWidth-2:0], 1'b0};
    if (trial >= RemWidth'(value.denom)) begin
      next.remainder   = MantWidth'(trial - RemWidth'(value.denom));
      next.quotient[0] = 1'b1;
    end else begin
      next.remainder = MantWidth'(trial);
    end
    return next;
  endfunction

  // Register the issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_tag_q     <= '0;
      magnitude_tag_q <= '0;
    end else begin
      input_tag_q     <= '{valid: valid_i, context_index: context_i, dst: dst_i};
      magnitude_tag_q <= input_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    numer_q <= NumerWidth'(numer_i);
    denom_q <= DenomWidth'(denom_i);
  end

  // Take the magnitude of the numerator and the length of the denominator
  always_ff @(posedge clk) begin
    magnitude_negative_q <= numer_q[NumerWidth-1];
    magnitude_q          <= numer_q[NumerWidth-1] ? NumerWidth'(-numer_q) : NumerWidth'(numer_q);
    magnitude_denom_q    <= denom_q;
    denom_length_q       <= bit_length(MantWidth'(denom_q));
  end

  // Normalize both operands to the top bit
  // The mantissa quotient holds bits 17 to 0 of the quotient when the numerator is one bit longer
  // than the denominator, so the result is shifted right by one more than the length difference.
  // A longer numerator overflows and a shift past the mantissa quotient leaves 0.
  always_comb begin
    numer_length = bit_length(magnitude_q);
    back_shift = (LengthWidth + 2)'(denom_length_q) - (LengthWidth + 2)'(numer_length) +
        (LengthWidth + 2)'(1);

    normalized.negative = magnitude_negative_q;
    normalized.zero = denom_length_q == '0;
    normalized.overflow = back_shift < 0;
    normalized.shift = (back_shift > $signed((LengthWidth + 2)'(QuotientWidth))) ?
        ShiftWidth'(QuotientWidth) : ShiftWidth'(back_shift);
    normalized.denom = MantWidth'(magnitude_denom_q) << (LengthWidth'(MantWidth) - denom_length_q);
    normalized.remainder = magnitude_q << (LengthWidth'(MantWidth) - numer_length);
    normalized.quotient = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tag_q <= '0;
    end else begin
      step_tag_q[0] <= magnitude_tag_q;
      for (int k = 1; k <= NumSteps; k++) begin
        step_tag_q[k] <= step_tag_q[k-1];
      end
    end
  end

  // Step the quotient bits
  // A step loads only behind a valid issue, so the idle pipeline holds still.
  always_ff @(posedge clk) begin
    if (magnitude_tag_q.valid) begin
      step_q[0] <= normalized;
    end
    for (int k = 1; k <= NumSteps; k++) begin
      if (step_tag_q[k-1].valid) begin
        step_q[k] <= divide_step(step_q[k-1], k - 1);
      end
    end
  end

  // Shift back, saturate and apply the sign
  assign quotient = step_q[NumSteps].quotient >> step_q[NumSteps].shift;

  always_comb begin
    if (step_q[NumSteps].zero) begin
      result = '0;
    end else if (step_q[NumSteps].negative) begin
      result = (step_q[NumSteps].overflow || quotient > PositiveLimit + 1'b1) ?
          NegativeLimit : -quotient;
    end else begin
      result = (step_q[NumSteps].overflow || quotient > PositiveLimit) ? PositiveLimit : quotient;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_tag_q <= '0;
    end else begin
      result_tag_q <= step_tag_q[NumSteps];
    end
  end

  always_ff @(posedge clk) begin
    result_q <= result;
  end

  assign wr_valid_o = result_tag_q.valid;
  assign wr_context_o = result_tag_q.context_index;
  assign wr_dst_o = result_tag_q.dst;
  assign wr_data_o = result_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Known issue control
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("tlp divider: unknown issue");

  // Stay inside the specified operand range
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_i |-> numer_i == DataWidth'(NumerWidth'(numer_i)) &&
                   denom_i[DataWidth-1:DenomWidth] == '0)
  else $error("tlp divider: operands %0d / %0d out of range", numer_i, denom_i);

  // Keep the remainder below the normalized denominator
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_tag_q[1].valid && !step_q[1].zero |-> step_q[1].remainder < step_q[1].denom)
  else $error("tlp divider: remainder above the denominator after the first bit");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
