// Context register files

module cg_tlp_regfile #(
    localparam int NumContexts = cg_tlp_pkg::NumContexts,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int NumRails = cg_tlp_pkg::NumRails,
    localparam int RailWidth = cg_tlp_pkg::RailWidth,
    localparam int NumCoefs = cg_tlp_pkg::NumCoefs,
    localparam int CoefWidth = cg_tlp_pkg::CoefWidth,
    localparam int CoefIndexWidth = cg_tlp_pkg::CoefIndexWidth,
    localparam int DataWidth = cg_tlp_pkg::DataWidth,
    localparam int NumFactorPorts = 4,
    localparam int NumAluPorts = 3,
    localparam int NumVectorPorts = 2
) (
    input logic clk,
    input logic rst_n,

    // Loads
    input logic                                                        scalars_valid_i,
    input logic                    [  ContextWidth-1:0]                scalars_context_i,
    input cg_tlp_pkg::scalars_t                                        scalars_i,
    input logic                                                        state_valid_i,
    input logic                    [  ContextWidth-1:0]                state_context_i,
    input cg_tlp_pkg::loop_state_t                                     state_i,
    input logic                                                        rails_valid_i,
    input logic                    [  ContextWidth-1:0]                rails_context_i,
    input logic                    [      NumRails-1:0][RailWidth-1:0] rails_i,
    input logic                                                        coef_valid_i,
    input logic                    [  ContextWidth-1:0]                coef_context_i,
    input logic                    [CoefIndexWidth-1:0]                coef_index_i,
    input logic                    [     CoefWidth-1:0]                coef_i,

    // Unit results
    input cg_tlp_pkg::write_t mul0_wr_i,
    input cg_tlp_pkg::write_t mul1_wr_i,
    input cg_tlp_pkg::write_t alu_wr_i,
    input cg_tlp_pkg::write_t cordic_wr_i,
    input cg_tlp_pkg::write_t div_wr_i,

    // Operand reads
    input  logic                  [NumFactorPorts-1:0][ContextWidth-1:0] factor_context_i,
    input  cg_tlp_pkg::reg_addr_t [NumFactorPorts-1:0]                   factor_addr_i,
    output logic                  [NumFactorPorts-1:0][   DataWidth-1:0] factor_data_o,
    input  logic                  [  ContextWidth-1:0]                   alu_context_i,
    input  cg_tlp_pkg::reg_addr_t [   NumAluPorts-1:0]                   alu_addr_i,
    output logic                  [   NumAluPorts-1:0][   DataWidth-1:0] alu_data_o,
    input  logic                  [  ContextWidth-1:0]                   vector_context_i,
    input  cg_tlp_pkg::reg_addr_t [NumVectorPorts-1:0]                   vector_addr_i,
    output logic                  [NumVectorPorts-1:0][   DataWidth-1:0] vector_data_o,

    // Retired values
    output cg_tlp_pkg::view_t [NumContexts-1:0] view_o
);

  import cg_tlp_pkg::*;

  typedef logic signed [DataWidth-1:0] data_t;

  logic [NumContexts-1:0][NumRails-1:0][RailWidth-1:0] rails_q;
  scalars_t [NumContexts-1:0] scalars_q;
  loop_state_t [NumContexts-1:0] state_q;
  logic [NumContexts-1:0][NumCoefs-1:0][CoefWidth-1:0] coefs_q;
  logic [NumContexts-1:0][NumProdRegs-1:0][ProductWidth-1:0] prod0_q;
  logic [NumContexts-1:0][NumProdRegs-1:0][ProductWidth-1:0] prod1_q;
  logic [NumContexts-1:0][NumAluRegs-1:0][DataWidth-1:0] alu_q;
  logic [NumContexts-1:0][NumAngleRegs-1:0][AngleWidth-1:0] angle_q;

  // Check that an address falls in a bank
  function automatic logic in_bank(input reg_addr_t addr, input reg_addr_t base, input int size);
    return int'(addr) >= int'(base) && int'(addr) < int'(base) + size;
  endfunction

  // Read the registers a multiplier can take
  function automatic data_t read_factor(input logic [ContextWidth-1:0] context_index,
                                        input reg_addr_t addr);
    data_t value;
    value = '0;
    if (in_bank(addr, RegRailBase, NumRails)) begin
      value = data_t'($signed(rails_q[context_index][addr-RegRailBase]));
    end
    if (in_bank(addr, RegCoefBase, NumCoefs)) begin
      value = data_t'(coefs_q[context_index][addr-RegCoefBase]);
    end
    if (in_bank(addr, RegAluBase, NumAluRegs)) begin
      value = $signed(alu_q[context_index][addr-RegAluBase]);
    end
    if (in_bank(addr, RegAngleBase, NumAngleRegs)) begin
      value = data_t'($signed(angle_q[context_index][addr-RegAngleBase]));
    end
    unique case (addr)
      RegAidHigh: value = data_t'(AidHigh);
      RegAidLow:  value = data_t'(AidLow);
      RegRho:     value = data_t'(scalars_q[context_index].rho);
      RegBeta:    value = data_t'(scalars_q[context_index].beta);
      RegPrevI:   value = data_t'(state_q[context_index].prev_i);
      RegPrevQ:   value = data_t'(state_q[context_index].prev_q);
      default:    ;
    endcase
    return value;
  endfunction

  // Read any register
  function automatic data_t read_any(input logic [ContextWidth-1:0] context_index,
                                     input reg_addr_t addr);
    data_t value;
    value = read_factor(context_index, addr);
    if (in_bank(addr, RegProd0Base, NumProdRegs)) begin
      value = data_t'($signed(prod0_q[context_index][addr-RegProd0Base]));
    end
    if (in_bank(addr, RegProd1Base, NumProdRegs)) begin
      value = data_t'($signed(prod1_q[context_index][addr-RegProd1Base]));
    end
    unique case (addr)
      RegCarrFreq: value = data_t'(scalars_q[context_index].carr_freq);
      RegCodeFreq: value = data_t'({1'b0, scalars_q[context_index].code_freq});
      RegRate:     value = data_t'(state_q[context_index].rate);
      RegProp:     value = data_t'(state_q[context_index].prop);
      default:     ;
    endcase
    return value;
  endfunction

  // Load the dump fields, the loop state, the rails and the coefficients
  always_ff @(posedge clk) begin
    if (scalars_valid_i) begin
      scalars_q[scalars_context_i] <= scalars_i;
    end
    if (state_valid_i) begin
      state_q[state_context_i] <= state_i;
    end
    if (rails_valid_i) begin
      rails_q[rails_context_i] <= rails_i;
    end
    if (coef_valid_i) begin
      coefs_q[coef_context_i][coef_index_i] <= coef_i;
    end
  end

  // Write the unit results
  always_ff @(posedge clk) begin
    if (mul0_wr_i.valid) begin
      prod0_q[mul0_wr_i.context_index][mul0_wr_i.dst-RegProd0Base] <= ProductWidth'(mul0_wr_i.data);
    end
    if (mul1_wr_i.valid) begin
      prod1_q[mul1_wr_i.context_index][mul1_wr_i.dst-RegProd1Base] <= ProductWidth'(mul1_wr_i.data);
    end
    if (alu_wr_i.valid) begin
      alu_q[alu_wr_i.context_index][alu_wr_i.dst-RegAluBase] <= alu_wr_i.data;
    end
    if (cordic_wr_i.valid) begin
      angle_q[cordic_wr_i.context_index][cordic_wr_i.dst-RegAngleBase] <=
          AngleWidth'(cordic_wr_i.data);
    end
    if (div_wr_i.valid) begin
      angle_q[div_wr_i.context_index][div_wr_i.dst-RegAngleBase] <= AngleWidth'(div_wr_i.data);
    end
  end

  // Read the operands
  always_comb begin
    for (int port = 0; port < NumFactorPorts; port++) begin
      factor_data_o[port] = read_factor(factor_context_i[port], factor_addr_i[port]);
    end
    for (int port = 0; port < NumAluPorts; port++) begin
      alu_data_o[port] = read_any(alu_context_i, alu_addr_i[port]);
    end
    for (int port = 0; port < NumVectorPorts; port++) begin
      vector_data_o[port] = alu_q[vector_context_i][vector_addr_i[port]-RegAluBase];
    end
  end

  // Show the retired values of every context
  // The loop state keeps the low 32 bits of the proportional code term, which the code word uses in
  // full.
  function automatic logic signed [WordWidth-1:0] clamp_word(
      input logic signed [DataWidth-1:0] value);
    logic signed [DataWidth-1:0] upper;
    logic signed [DataWidth-1:0] lower;
    upper = DataWidth'({1'b0, {(WordWidth - 1) {1'b1}}});
    lower = -upper - DataWidth'(1);
    if (value > upper) begin
      return {1'b0, {(WordWidth - 1) {1'b1}}};
    end else if (value < lower) begin
      return {1'b1, {(WordWidth - 1) {1'b0}}};
    end
    return WordWidth'(value);
  endfunction

  always_comb begin
    for (int index = 0; index < NumContexts; index++) begin
      view_o[index].rail_ve_i   = rails_q[index][XVeI-RegRailBase];
      view_o[index].rail_ve_q   = rails_q[index][XVeQ-RegRailBase];
      view_o[index].rail_p_i    = rails_q[index][XPI-RegRailBase];
      view_o[index].rail_p_q    = rails_q[index][XPQ-RegRailBase];
      view_o[index].rail_vl_i   = rails_q[index][XVlI-RegRailBase];
      view_o[index].rail_vl_q   = rails_q[index][XVlQ-RegRailBase];
      view_o[index].prompt_i    = RailWidth'(alu_q[index][YPI-RegAluBase]);
      view_o[index].prompt_q    = RailWidth'(alu_q[index][YPQ-RegAluBase]);
      view_o[index].phase_error = AngleWidth'(alu_q[index][PhaseError-RegAluBase]);
      view_o[index].freq_error  = AngleWidth'(alu_q[index][FreqError-RegAluBase]);
      view_o[index].code_error  = CodeErrorWidth'(angle_q[index][CodeError-RegAngleBase]);
      view_o[index].carr_freq   = WordWidth'(alu_q[index][CarrFreqNew-RegAluBase]);
      view_o[index].code_freq   = WordWidth'(alu_q[index][CodeFreqNew-RegAluBase]);
      view_o[index].carr_step   = WordWidth'(alu_q[index][CarrStep-RegAluBase]);
      view_o[index].rate        = RateWidth'(alu_q[index][RateNew-RegAluBase]);
      view_o[index].prop        = clamp_word(alu_q[index][TermCp-RegAluBase]);
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Write every unit into its own bank
  assert property (@(posedge clk) disable iff (!rst_n) mul0_wr_i.valid |-> in_bank(
      mul0_wr_i.dst, RegProd0Base, NumProdRegs
  ))
  else $error("tlp regfile: multiplier 0 writes register %0d", mul0_wr_i.dst);

  assert property (@(posedge clk) disable iff (!rst_n) mul1_wr_i.valid |-> in_bank(
      mul1_wr_i.dst, RegProd1Base, NumProdRegs
  ))
  else $error("tlp regfile: multiplier 1 writes register %0d", mul1_wr_i.dst);

  assert property (@(posedge clk) disable iff (!rst_n) alu_wr_i.valid |-> in_bank(
      alu_wr_i.dst, RegAluBase, NumAluRegs
  ))
  else $error("tlp regfile: ALU writes register %0d", alu_wr_i.dst);

  assert property (@(posedge clk) disable iff (!rst_n) cordic_wr_i.valid |-> in_bank(
      cordic_wr_i.dst, RegAngleBase, NumAngleRegs
  ))
  else $error("tlp regfile: CORDIC writes register %0d", cordic_wr_i.dst);

  assert property (@(posedge clk) disable iff (!rst_n) div_wr_i.valid |-> in_bank(
      div_wr_i.dst, RegAngleBase, NumAngleRegs
  ))
  else $error("tlp regfile: divider writes register %0d", div_wr_i.dst);

  // Never write one angle register from both units at once
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(cordic_wr_i.valid && div_wr_i.valid &&
                     cordic_wr_i.context_index == div_wr_i.context_index &&
                     cordic_wr_i.dst == div_wr_i.dst))
  else $error("tlp regfile: CORDIC and divider write register %0d together", div_wr_i.dst);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
