// Saturating ALU

module cg_tlp_alu #(
    localparam int DataWidth = cg_tlp_pkg::DataWidth,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int RegAddrWidth = cg_tlp_pkg::RegAddrWidth
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid_i,
    input  logic                [ContextWidth-1:0] context_i,
    input  logic                [RegAddrWidth-1:0] dst_i,
    input  cg_tlp_pkg::alu_op_e                    op_i,
    input  cg_tlp_pkg::cond_e                      cond_i,
    input  cg_tlp_pkg::clamp_e                     clamp_i,
    input  cg_tlp_pkg::mode_t                      mode_i,
    input  logic signed         [   DataWidth-1:0] a_i,
    input  logic signed         [   DataWidth-1:0] b_i,
    input  logic signed         [   DataWidth-1:0] c_i,
    output logic                                   wr_valid_o,
    output logic                [ContextWidth-1:0] wr_context_o,
    output logic                [RegAddrWidth-1:0] wr_dst_o,
    output logic signed         [   DataWidth-1:0] wr_data_o
);

  import cg_tlp_pkg::*;

  localparam int Width = AluWidth;
  localparam int ShiftAmountWidth = 6;
  localparam int HalfWord = 16;
  localparam int CombineShift = 14;
  localparam int CombineRound = 8192;
  localparam int AidShift = 32;

  typedef logic signed [Width-1:0] value_t;

  typedef enum logic [2:0] {
    ShiftNone,
    ShiftOne,
    ShiftCombine,
    ShiftAid,
    ShiftCoef
  } shift_e;

  typedef struct packed {
    logic valid;
    logic [ContextWidth-1:0] context_index;
    logic [RegAddrWidth-1:0] dst;
  } tag_t;

  // Operands
  tag_t operand_tag_q;
  alu_op_e op_q;
  clamp_e operand_clamp_q;
  logic take_q;
  logic [1:0] code_pick_q;
  value_t a_q;
  value_t b_q;
  value_t c_q;

  // Sum
  tag_t sum_tag_q;
  value_t sum_q;
  shift_e sum_shift_q;
  logic [ShiftWidth-1:0] sum_coef_shift_q;
  clamp_e sum_clamp_q;
  logic sum_choose_q;
  logic sum_take_q;
  value_t sum_alternate_q;

  // Shift
  tag_t shift_tag_q;
  value_t shifted_q;
  logic shifted_round_q;
  clamp_e shift_clamp_q;
  logic shift_choose_q;
  logic shift_take_q;
  value_t shift_alternate_q;

  value_t addend_a;
  value_t addend_b;
  value_t addend_c;
  logic carry_in;
  shift_e shift_kind;
  logic choose;

  logic [ShiftAmountWidth-1:0] shift_amount;
  logic round;

  value_t rounded;
  value_t clamped;

  // Resolve the mode predicate
  // The code select and the CORDIC read the other mode flags.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic predicate(input cond_e cond, input mode_t mode);
    unique case (cond)
      CondCombine: return mode.combine;
      CondPower:   return mode.power;
      CondTm61:    return mode.tm61;
      CondPhase:   return mode.phase_on;
      CondFll:     return mode.fll_on;
      default:     return 1'b1;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Saturate to a signed or unsigned range
  function automatic value_t saturate(input value_t value, input value_t low, input value_t high);
    if (value > high) begin
      return high;
    end
    if (value < low) begin
      return low;
    end
    return value;
  endfunction

  // Register the operands and the mode predicates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_tag_q <= '0;
    end else begin
      operand_tag_q <= '{valid: valid_i, context_index: context_i, dst: dst_i};
    end
  end

  always_ff @(posedge clk) begin
    op_q            <= op_i;
    operand_clamp_q <= clamp_i;
    take_q          <= predicate(cond_i, mode_i);
    code_pick_q     <= {mode_i.double_delta, mode_i.tm61};
    a_q             <= Width'(a_i);
    b_q             <= Width'(b_i);
    c_q             <= Width'(c_i);
  end

  // Choose the addends of the operation
  always_comb begin
    addend_a   = a_q;
    addend_b   = b_q;
    addend_c   = '0;
    carry_in   = 1'b0;
    shift_kind = ShiftNone;
    choose     = 1'b0;
    unique case (op_q)
      AluAdd:      addend_c = c_q;
      AluSub: begin
        addend_b = ~b_q;
        addend_c = c_q;
        carry_in = 1'b1;
      end
      AluHalfSub: begin
        addend_b   = ~b_q;
        carry_in   = 1'b1;
        shift_kind = ShiftOne;
      end
      AluCombine: begin
        addend_c   = value_t'(CombineRound);
        shift_kind = ShiftCombine;
        choose     = 1'b1;
      end
      AluTerm: begin
        addend_a   = a_q <<< HalfWord;
        shift_kind = ShiftCoef;
      end
      AluAid: begin
        addend_a   = a_q <<< HalfWord;
        addend_b   = b_q <<< HalfWord;
        addend_c   = c_q;
        shift_kind = ShiftAid;
      end
      AluShiftAdd: addend_b = b_q >>> HalfWord;
      AluSelect: begin
        addend_a = take_q ? a_q : '0;
        addend_b = take_q ? '0 : b_q;
      end
      AluCodeSelect: begin
        addend_a = (code_pick_q == 2'b00) ? a_q : '0;
        addend_b = code_pick_q[1] ? b_q : '0;
        addend_c = (code_pick_q == 2'b01) ? c_q : '0;
      end
      default: begin
        addend_a = '0;
        addend_b = '0;
      end
    endcase
  end

  // Add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tag_q <= '0;
    end else begin
      sum_tag_q <= operand_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    sum_q            <= addend_a + addend_b + addend_c + value_t'(carry_in);
    sum_shift_q      <= shift_kind;
    sum_coef_shift_q <= c_q[MantissaWidth+:ShiftWidth];
    sum_clamp_q      <= operand_clamp_q;
    sum_choose_q     <= choose;
    sum_take_q       <= take_q;
    sum_alternate_q  <= c_q;
  end

  // Shift, adding the rounding half below the last kept bit
  always_comb begin
    round = 1'b0;
    unique case (sum_shift_q)
      ShiftOne:     shift_amount = ShiftAmountWidth'(1);
      ShiftCombine: shift_amount = ShiftAmountWidth'(CombineShift);
      ShiftAid:     shift_amount = ShiftAmountWidth'(AidShift);
      ShiftCoef: begin
        round        = sum_coef_shift_q != '0;
        shift_amount = round ? sum_coef_shift_q - 1'b1 : '0;
      end
      default:      shift_amount = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_tag_q <= '0;
    end else begin
      shift_tag_q <= sum_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    shifted_q         <= (sum_q >>> shift_amount) + value_t'(round);
    shifted_round_q   <= round;
    shift_clamp_q     <= sum_clamp_q;
    shift_choose_q    <= sum_choose_q;
    shift_take_q      <= sum_take_q;
    shift_alternate_q <= sum_alternate_q;
  end

  // Drop the rounding bit and saturate
  assign rounded = shifted_round_q ? (shifted_q >>> 1) : shifted_q;

  always_comb begin
    unique case (shift_clamp_q)
      ClampS16: clamped = saturate(rounded, -(value_t'(1) <<< 15), (value_t'(1) <<< 15) - 1);
      ClampS32: clamped = saturate(rounded, -(value_t'(1) <<< 31), (value_t'(1) <<< 31) - 1);
      ClampS48: clamped = saturate(rounded, -(value_t'(1) <<< 47), (value_t'(1) <<< 47) - 1);
      ClampU32: clamped = saturate(rounded, '0, (value_t'(1) <<< 32) - 1);
      default:  clamped = rounded;
    endcase
  end

  // Write back, or pass the alternate when the mode says so
  assign wr_valid_o = shift_tag_q.valid;
  assign wr_context_o = shift_tag_q.context_index;
  assign wr_dst_o = shift_tag_q.dst;
  assign wr_data_o = DataWidth'((shift_choose_q && !shift_take_q) ? shift_alternate_q : clamped);

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Known issue controls
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("tlp alu: unknown issue");

  // Keep every result inside the register width
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid_o && !(shift_choose_q && !shift_take_q) |->
                   clamped == value_t'(DataWidth'(clamped)))
  else $error("tlp alu: result %0d overflows the register width", clamped);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
