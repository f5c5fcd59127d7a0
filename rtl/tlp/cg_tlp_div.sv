// Pipelined saturating divider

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
  localparam int RemWidth = DenomWidth + 1;
  localparam int FractionBits = 16;
  localparam int GuardBits = QuotientWidth - FractionBits;
  localparam int NumSteps = QuotientWidth;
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
    logic [GuardBits-1:0] numer_low;
    logic [DenomWidth-1:0] denom;
    logic [RemWidth-1:0] remainder;
    logic [QuotientWidth-1:0] quotient;
  } step_t;

  tag_t input_tag_q;
  logic signed [NumerWidth-1:0] numer_q;
  logic [DenomWidth-1:0] denom_q;

  tag_t magnitude_tag_q;
  logic magnitude_negative_q;
  logic magnitude_zero_q;
  logic [NumerWidth-1:0] magnitude_q;
  logic [DenomWidth-1:0] magnitude_denom_q;

  tag_t [NumSteps:0] step_tag_q;
  step_t [NumSteps:0] step_q;

  step_t aligned;
  step_t [NumSteps-1:0] stepped;
  logic [QuotientWidth-1:0] quotient;
  logic [QuotientWidth-1:0] result;

  // Develop one quotient bit
  function automatic step_t divide_step(input step_t value, input int index);
    step_t next;
    logic [RemWidth-1:0] trial;
    logic numer_bit;
    next = value;
    numer_bit = (index < GuardBits) ? value.numer_low[GuardBits-1-index] : 1'b0;
    trial = {value.remainder[RemWidth-2:0], numer_bit};
    next.quotient = {value.quotient[QuotientWidth-2:0], 1'b0};
    if (trial >= RemWidth'(value.denom)) begin
      next.remainder   = trial - RemWidth'(value.denom);
      next.quotient[0] = 1'b1;
    end else begin
      next.remainder = trial;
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

  // Take the magnitude of the numerator
  always_ff @(posedge clk) begin
    magnitude_negative_q <= numer_q[NumerWidth-1];
    magnitude_zero_q     <= denom_q == '0;
    magnitude_q          <= numer_q[NumerWidth-1] ? NumerWidth'(-numer_q) : NumerWidth'(numer_q);
    magnitude_denom_q    <= denom_q;
  end

  // Align the numerator below the quotient limit and test for overflow
  // The quotient is developed from bit 17, so the partial remainder starts at the numerator without
  // its two low bits, and a start at or above the denominator means a quotient of 2^18 or more.
  always_comb begin
    aligned.negative = magnitude_negative_q;
    aligned.zero = magnitude_zero_q;
    aligned.numer_low = magnitude_q[GuardBits-1:0];
    aligned.denom = magnitude_denom_q;
    aligned.remainder = RemWidth'(magnitude_q >> GuardBits);
    aligned.overflow = aligned.remainder >= RemWidth'(magnitude_denom_q);
    aligned.quotient = '0;
  end

  // Step the quotient bits
  for (genvar k = 0; k < NumSteps; k++) begin : gen_step
    assign stepped[k] = divide_step(step_q[k], k);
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

  always_ff @(posedge clk) begin
    step_q[0] <= aligned;
    for (int k = 1; k <= NumSteps; k++) begin
      step_q[k] <= stepped[k-1];
    end
  end

  // Saturate and apply the sign
  assign quotient = step_q[NumSteps].quotient;

  always_comb begin
    if (step_q[NumSteps].zero) begin
      result = '0;
    end else if (step_q[NumSteps].negative) begin
      result = (step_q[NumSteps].overflow || quotient > PositiveLimit) ? NegativeLimit : -quotient;
    end else begin
      result = (step_q[NumSteps].overflow || quotient > PositiveLimit) ? PositiveLimit : quotient;
    end
  end

  assign wr_valid_o = step_tag_q[NumSteps].valid;
  assign wr_context_o = step_tag_q[NumSteps].context_index;
  assign wr_dst_o = step_tag_q[NumSteps].dst;
  assign wr_data_o = result;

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

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
