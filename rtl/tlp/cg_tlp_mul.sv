// Pipelined signed multiplier

module cg_tlp_mul #(
    localparam int FactorWidth  = cg_tlp_pkg::FactorWidth,
    localparam int ProductWidth = cg_tlp_pkg::ProductWidth,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int RegAddrWidth = cg_tlp_pkg::RegAddrWidth
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           valid_i,
    input  logic        [ContextWidth-1:0] context_i,
    input  logic        [RegAddrWidth-1:0] dst_i,
    input  logic signed [ FactorWidth-1:0] a_i,
    input  logic signed [ FactorWidth-1:0] b_i,
    output logic                           wr_valid_o,
    output logic        [ContextWidth-1:0] wr_context_o,
    output logic        [RegAddrWidth-1:0] wr_dst_o,
    output logic signed [ProductWidth-1:0] wr_data_o
);

  localparam int SplitWidth = FactorWidth / 2;
  localparam int PartialWidth = FactorWidth + SplitWidth + 1;

  typedef struct packed {
    logic valid;
    logic [ContextWidth-1:0] context_index;
    logic [RegAddrWidth-1:0] dst;
  } tag_t;

  tag_t operand_tag_q;
  tag_t partial_tag_q;
  logic signed [FactorWidth-1:0] a_q;
  logic signed [FactorWidth-1:0] b_q;
  logic signed [PartialWidth-1:0] partial_high_q;
  logic signed [PartialWidth-1:0] partial_low_q;

  // Track the issue down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_tag_q <= '0;
      partial_tag_q <= '0;
    end else begin
      operand_tag_q <= '{valid: valid_i, context_index: context_i, dst: dst_i};
      partial_tag_q <= operand_tag_q;
    end
  end

  // Register the operands
  always_ff @(posedge clk) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // Form two partial products on the halves of b
  always_ff @(posedge clk) begin
    partial_high_q <= PartialWidth'(a_q * $signed(b_q[FactorWidth-1:SplitWidth]));
    partial_low_q  <= PartialWidth'(a_q * $signed({1'b0, b_q[SplitWidth-1:0]}));
  end

  // Add the partial products
  assign wr_valid_o = partial_tag_q.valid;
  assign wr_context_o = partial_tag_q.context_index;
  assign wr_dst_o = partial_tag_q.dst;
  assign wr_data_o = (ProductWidth'(partial_high_q) <<< SplitWidth) + ProductWidth'(partial_low_q);

endmodule
