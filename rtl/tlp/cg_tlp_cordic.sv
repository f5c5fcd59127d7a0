// Vectoring CORDIC with pair normalization

module cg_tlp_cordic #(
    localparam int DataWidth = cg_tlp_pkg::DataWidth,
    localparam int AngleWidth = cg_tlp_pkg::AngleWidth,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int RegAddrWidth = cg_tlp_pkg::RegAddrWidth
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           valid_i,
    input  logic        [ContextWidth-1:0] context_i,
    input  logic        [RegAddrWidth-1:0] dst_i,
    input  logic                           four_quadrant_i,
    input  logic signed [   DataWidth-1:0] a_i,
    input  logic signed [   DataWidth-1:0] b_i,
    output logic                           wr_valid_o,
    output logic        [ContextWidth-1:0] wr_context_o,
    output logic        [RegAddrWidth-1:0] wr_dst_o,
    output logic signed [  AngleWidth-1:0] wr_data_o
);

  localparam int InputWidth = 34;
  localparam int RailWidth = cg_tlp_pkg::RailWidth;
  localparam int ShiftCountWidth = 5;
  localparam int VectorWidth = 26;
  localparam int InputScale = 6;
  localparam int NumIterations = cg_tlp_atan_pkg::AtanStages;
  localparam logic [AngleWidth-1:0] HalfTurn = AngleWidth'(1) << (AngleWidth - 1);

  typedef struct packed {
    logic valid;
    logic [ContextWidth-1:0] context_index;
    logic [RegAddrWidth-1:0] dst;
  } tag_t;

  typedef struct packed {
    logic signed [VectorWidth-1:0] x;
    logic signed [VectorWidth-1:0] y;
    logic [AngleWidth-1:0] z;
  } vector_t;

  // Input and normalization
  tag_t input_tag_q;
  logic input_four_q;
  logic signed [InputWidth-1:0] input_a_q;
  logic signed [InputWidth-1:0] input_b_q;

  tag_t scale_tag_q;
  logic scale_four_q;
  logic signed [InputWidth-1:0] scale_a_q;
  logic signed [InputWidth-1:0] scale_b_q;
  logic [ShiftCountWidth-1:0] scale_shift_q;

  tag_t pair_tag_q;
  logic pair_four_q;
  logic signed [RailWidth-1:0] pair_a_q;
  logic signed [RailWidth-1:0] pair_b_q;

  // Iterations
  tag_t [NumIterations-1:0] stage_tag_q;
  vector_t [NumIterations-1:0] stage_q;

  logic [InputWidth-1:0] magnitudes;
  logic [ShiftCountWidth:0] bit_length;
  logic [ShiftCountWidth-1:0] shift;
  vector_t start;
  // Only the angle of the last iteration is written.
  // verilator lint_off UNUSEDSIGNAL
  vector_t last;
  // verilator lint_on UNUSEDSIGNAL

  // Take one iteration of the vectoring rotation
  function automatic vector_t iterate(input vector_t value, input int k);
    vector_t next;
    if (!value.y[VectorWidth-1]) begin
      next.x = value.x + (value.y >>> k);
      next.y = value.y - (value.x >>> k);
      next.z = value.z + cg_tlp_atan_pkg::Atan[k];
    end else begin
      next.x = value.x - (value.y >>> k);
      next.y = value.y + (value.x >>> k);
      next.z = value.z - cg_tlp_atan_pkg::Atan[k];
    end
    return next;
  endfunction

  // Register the issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_tag_q <= '0;
      scale_tag_q <= '0;
      pair_tag_q  <= '0;
    end else begin
      input_tag_q <= '{valid: valid_i, context_index: context_i, dst: dst_i};
      scale_tag_q <= input_tag_q;
      pair_tag_q  <= scale_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    input_four_q <= four_quadrant_i;
    input_a_q    <= InputWidth'(a_i);
    input_b_q    <= InputWidth'(b_i);
  end

  // Find the shift that brings the pair to 16 bits
  assign magnitudes = (input_a_q[InputWidth-1] ? ~input_a_q : input_a_q) |
      (input_b_q[InputWidth-1] ? ~input_b_q : input_b_q);

  always_comb begin
    bit_length = '0;
    for (int i = 0; i < InputWidth; i++) begin
      if (magnitudes[i]) begin
        bit_length = (ShiftCountWidth + 1)'(i + 1);
      end
    end
  end

  assign shift = (bit_length > (ShiftCountWidth + 1)'(RailWidth - 1)) ?
      ShiftCountWidth'(bit_length - (ShiftCountWidth + 1)'(RailWidth - 1)) : '0;

  always_ff @(posedge clk) begin
    scale_four_q  <= input_four_q;
    scale_a_q     <= input_a_q;
    scale_b_q     <= input_b_q;
    scale_shift_q <= shift;
  end

  // Shift the pair
  always_ff @(posedge clk) begin
    pair_four_q <= scale_four_q;
    pair_a_q    <= RailWidth'(scale_a_q >>> scale_shift_q);
    pair_b_q    <= RailWidth'(scale_b_q >>> scale_shift_q);
  end

  // Rotate into the right half-plane
  always_comb begin
    if (pair_a_q < 0) begin
      start.x = -(VectorWidth'(pair_a_q) <<< InputScale);
      start.y = -(VectorWidth'(pair_b_q) <<< InputScale);
      start.z = pair_four_q ? HalfTurn : '0;
    end else begin
      start.x = VectorWidth'(pair_a_q) <<< InputScale;
      start.y = VectorWidth'(pair_b_q) <<< InputScale;
      start.z = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_tag_q <= '0;
    end else begin
      stage_tag_q[0] <= pair_tag_q;
      for (int k = 1; k < NumIterations; k++) begin
        stage_tag_q[k] <= stage_tag_q[k-1];
      end
    end
  end

  // Iterate, one stage per angle
  // A stage loads only behind a valid issue, so the idle pipeline holds still.
  always_ff @(posedge clk) begin
    if (pair_tag_q.valid) begin
      stage_q[0] <= start;
    end
    for (int k = 1; k < NumIterations; k++) begin
      if (stage_tag_q[k-1].valid) begin
        stage_q[k] <= iterate(stage_q[k-1], k - 1);
      end
    end
  end

  // Write the angle of the last iteration
  assign last = iterate(stage_q[NumIterations-1], NumIterations - 1);
  assign wr_valid_o = stage_tag_q[NumIterations-1].valid;
  assign wr_context_o = stage_tag_q[NumIterations-1].context_index;
  assign wr_dst_o = stage_tag_q[NumIterations-1].dst;
  assign wr_data_o = last.z;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Known issue control
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("tlp cordic: unknown issue");

  // Keep the operands inside the normalizer
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_i |-> a_i == DataWidth'(InputWidth'(a_i)) && b_i == DataWidth'(InputWidth'(b_i)))
  else $error("tlp cordic: operand wider than %0d bits", InputWidth);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
