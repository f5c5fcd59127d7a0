// Register file of one context

module cg_tlp_regfile_bank #(
    localparam int NumRails = cg_tlp_pkg::NumRails,
    localparam int RailWidth = cg_tlp_pkg::RailWidth,
    localparam int NumCoefs = cg_tlp_pkg::NumCoefs,
    localparam int CoefWidth = cg_tlp_pkg::CoefWidth,
    localparam int CoefIndexWidth = cg_tlp_pkg::CoefIndexWidth,
    localparam int DataWidth = cg_tlp_pkg::DataWidth,
    localparam int ProductWidth = cg_tlp_pkg::ProductWidth,
    localparam int AngleWidth = cg_tlp_pkg::AngleWidth,
    localparam int NumFactorPorts = 4,
    localparam int NumAluPorts = 3,
    localparam int NumVectorPorts = 2
) (
    input logic clk,
    input logic rst_n,

    // Loads
    input logic                                                        scalars_valid_i,
    input cg_tlp_pkg::scalars_t                                        scalars_i,
    input logic                                                        state_valid_i,
    input cg_tlp_pkg::loop_state_t                                     state_i,
    input logic                                                        rails_valid_i,
    input logic                    [      NumRails-1:0][RailWidth-1:0] rails_i,
    input logic                                                        coef_valid_i,
    input logic                    [CoefIndexWidth-1:0]                coef_index_i,
    input logic                    [     CoefWidth-1:0]                coef_i,

    // Unit results
    input logic                                     mul0_valid_i,
    input cg_tlp_pkg::reg_addr_t                    mul0_dst_i,
    input logic                  [ProductWidth-1:0] mul0_data_i,
    input logic                                     mul1_valid_i,
    input cg_tlp_pkg::reg_addr_t                    mul1_dst_i,
    input logic                  [ProductWidth-1:0] mul1_data_i,
    input logic                                     alu_valid_i,
    input cg_tlp_pkg::reg_addr_t                    alu_dst_i,
    input logic                  [   DataWidth-1:0] alu_data_i,
    input logic                                     cordic_valid_i,
    input cg_tlp_pkg::reg_addr_t                    cordic_dst_i,
    input logic                  [  AngleWidth-1:0] cordic_data_i,
    input logic                                     div_valid_i,
    input cg_tlp_pkg::reg_addr_t                    div_dst_i,
    input logic                  [  AngleWidth-1:0] div_data_i,

    // Operand reads
    input  cg_tlp_pkg::reg_addr_t [NumFactorPorts-1:0]                factor_addr_i,
    output logic                  [NumFactorPorts-1:0][DataWidth-1:0] factor_data_o,
    input  cg_tlp_pkg::reg_addr_t [   NumAluPorts-1:0]                alu_addr_i,
    output logic                  [   NumAluPorts-1:0][DataWidth-1:0] alu_data_o,
    input  cg_tlp_pkg::reg_addr_t [NumVectorPorts-1:0]                vector_addr_i,
    output logic                  [NumVectorPorts-1:0][DataWidth-1:0] vector_data_o,

    // Retired values
    output cg_tlp_pkg::view_t view_o
);

  import cg_tlp_pkg::*;

  typedef logic signed [DataWidth-1:0] data_t;

  logic [NumRails-1:0][RailWidth-1:0] rails_q;
  scalars_t scalars_q;
  // Waive the previous-dump flag, which is loaded with the loop state but never read here.
  // verilator lint_off UNUSEDSIGNAL
  loop_state_t state_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumCoefs-1:0][CoefWidth-1:0] coefs_q;
  logic [NumProdRegs-1:0][ProductWidth-1:0] prod0_q;
  logic [NumProdRegs-1:0][ProductWidth-1:0] prod1_q;
  logic [NumAluRegs-1:0][DataWidth-1:0] alu_q;
  logic [NumAngleRegs-1:0][AngleWidth-1:0] angle_q;

  // Check that an address falls in a bank
  function automatic logic in_bank(input reg_addr_t addr, input reg_addr_t base, input int size);
    return int'(addr) >= int'(base) && int'(addr) < int'(base) + size;
  endfunction

  // Read the registers a multiplier can take
  function automatic data_t read_factor(input reg_addr_t addr);
    data_t value;
    value = '0;
    if (in_bank(addr, RegRailBase, NumRails)) begin
      value = data_t'($signed(rails_q[addr-RegRailBase]));
    end
    if (in_bank(addr, RegCoefBase, NumCoefs)) begin
      value = data_t'(coefs_q[addr-RegCoefBase]);
    end
    if (in_bank(addr, RegAluBase, NumAluRegs)) begin
      value = $signed(alu_q[addr-RegAluBase]);
    end
    if (in_bank(addr, RegAngleBase, NumAngleRegs)) begin
      value = data_t'($signed(angle_q[addr-RegAngleBase]));
    end
    unique case (addr)
      RegAidHigh: value = data_t'(AidHigh);
      RegAidLow:  value = data_t'(AidLow);
      RegRho:     value = data_t'(scalars_q.rho);
      RegBeta:    value = data_t'(scalars_q.beta);
      RegPrevI:   value = data_t'(state_q.prev_i);
      RegPrevQ:   value = data_t'(state_q.prev_q);
      default:    ;
    endcase
    return value;
  endfunction

  // Read any register
  function automatic data_t read_any(input reg_addr_t addr);
    data_t value;
    value = read_factor(addr);
    if (in_bank(addr, RegProd0Base, NumProdRegs)) begin
      value = data_t'($signed(prod0_q[addr-RegProd0Base]));
    end
    if (in_bank(addr, RegProd1Base, NumProdRegs)) begin
      value = data_t'($signed(prod1_q[addr-RegProd1Base]));
    end
    unique case (addr)
      RegCarrFreq: value = data_t'(scalars_q.carr_freq);
      RegCodeFreq: value = data_t'({1'b0, scalars_q.code_freq});
      RegRate:     value = data_t'(state_q.rate);
      RegProp:     value = data_t'(state_q.prop);
      default:     ;
    endcase
    return value;
  endfunction

  // Load the dump fields, the loop state, the rails and the coefficients
  always_ff @(posedge clk) begin
    if (scalars_valid_i) begin
      scalars_q <= scalars_i;
    end
    if (state_valid_i) begin
      state_q <= state_i;
    end
    if (rails_valid_i) begin
      rails_q <= rails_i;
    end
    if (coef_valid_i) begin
      coefs_q[coef_index_i] <= coef_i;
    end
  end

  // Write the unit results
  always_ff @(posedge clk) begin
    if (mul0_valid_i) begin
      prod0_q[mul0_dst_i-RegProd0Base] <= mul0_data_i;
    end
    if (mul1_valid_i) begin
      prod1_q[mul1_dst_i-RegProd1Base] <= mul1_data_i;
    end
    if (alu_valid_i) begin
      alu_q[alu_dst_i-RegAluBase] <= alu_data_i;
    end
    if (cordic_valid_i) begin
      angle_q[cordic_dst_i-RegAngleBase] <= cordic_data_i;
    end
    if (div_valid_i) begin
      angle_q[div_dst_i-RegAngleBase] <= div_data_i;
    end
  end

  // Read the operands
  always_comb begin
    for (int port = 0; port < NumFactorPorts; port++) begin
      factor_data_o[port] = read_factor(factor_addr_i[port]);
    end
    for (int port = 0; port < NumAluPorts; port++) begin
      alu_data_o[port] = read_any(alu_addr_i[port]);
    end
    for (int port = 0; port < NumVectorPorts; port++) begin
      vector_data_o[port] = alu_q[vector_addr_i[port]-RegAluBase];
    end
  end

  // Show the retired values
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
    view_o.rail_ve_i   = rails_q[XVeI-RegRailBase];
    view_o.rail_ve_q   = rails_q[XVeQ-RegRailBase];
    view_o.rail_p_i    = rails_q[XPI-RegRailBase];
    view_o.rail_p_q    = rails_q[XPQ-RegRailBase];
    view_o.rail_vl_i   = rails_q[XVlI-RegRailBase];
    view_o.rail_vl_q   = rails_q[XVlQ-RegRailBase];
    view_o.prompt_i    = RailWidth'(alu_q[YPI-RegAluBase]);
    view_o.prompt_q    = RailWidth'(alu_q[YPQ-RegAluBase]);
    view_o.phase_error = AngleWidth'(alu_q[PhaseError-RegAluBase]);
    view_o.freq_error  = AngleWidth'(alu_q[FreqError-RegAluBase]);
    view_o.code_error  = CodeErrorWidth'(angle_q[CodeError-RegAngleBase]);
    view_o.carr_freq   = WordWidth'(alu_q[CarrFreqNew-RegAluBase]);
    view_o.code_freq   = WordWidth'(alu_q[CodeFreqNew-RegAluBase]);
    view_o.carr_step   = WordWidth'(alu_q[CarrStep-RegAluBase]);
    view_o.rate        = RateWidth'(alu_q[RateNew-RegAluBase]);
    view_o.prop        = clamp_word(alu_q[TermCp-RegAluBase]);
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Write every unit into its own bank
  assert property (@(posedge clk) disable iff (!rst_n) mul0_valid_i |-> in_bank(
      mul0_dst_i, RegProd0Base, NumProdRegs
  ))
  else $error("tlp regfile: multiplier 0 writes register %0d", mul0_dst_i);

  assert property (@(posedge clk) disable iff (!rst_n) mul1_valid_i |-> in_bank(
      mul1_dst_i, RegProd1Base, NumProdRegs
  ))
  else $error("tlp regfile: multiplier 1 writes register %0d", mul1_dst_i);

  assert property (@(posedge clk) disable iff (!rst_n) alu_valid_i |-> in_bank(
      alu_dst_i, RegAluBase, NumAluRegs
  ))
  else $error("tlp regfile: ALU writes register %0d", alu_dst_i);

  assert property (@(posedge clk) disable iff (!rst_n) cordic_valid_i |-> in_bank(
      cordic_dst_i, RegAngleBase, NumAngleRegs
  ))
  else $error("tlp regfile: CORDIC writes register %0d", cordic_dst_i);

  assert property (@(posedge clk) disable iff (!rst_n) div_valid_i |-> in_bank(
      div_dst_i, RegAngleBase, NumAngleRegs
  ))
  else $error("tlp regfile: divider writes register %0d", div_dst_i);

  // Never write one angle register from both units at once
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(cordic_valid_i && div_valid_i && cordic_dst_i == div_dst_i))
  else $error("tlp regfile: CORDIC and divider write register %0d together", div_dst_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
