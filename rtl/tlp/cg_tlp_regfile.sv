// Context register files

module cg_tlp_regfile #(
    localparam int NumContexts = cg_tlp_pkg::NumContexts,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth,
    localparam int NumRails = cg_tlp_pkg::NumRails,
    localparam int RailWidth = cg_tlp_pkg::RailWidth,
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

  logic [NumContexts-1:0][NumFactorPorts-1:0][DataWidth-1:0] bank_factor_data;
  logic [NumContexts-1:0][NumAluPorts-1:0][DataWidth-1:0] bank_alu_data;
  logic [NumContexts-1:0][NumVectorPorts-1:0][DataWidth-1:0] bank_vector_data;

  // Write and read each context in its own bank
  for (genvar index = 0; index < NumContexts; index++) begin : gen_bank
    localparam logic [ContextWidth-1:0] Index = ContextWidth'(index);

    cg_tlp_regfile_bank u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .scalars_valid_i(scalars_valid_i && scalars_context_i == Index),
        .scalars_i      (scalars_i),
        .state_valid_i  (state_valid_i && state_context_i == Index),
        .state_i        (state_i),
        .rails_valid_i  (rails_valid_i && rails_context_i == Index),
        .rails_i        (rails_i),
        .coef_valid_i   (coef_valid_i && coef_context_i == Index),
        .coef_index_i   (coef_index_i),
        .coef_i         (coef_i),
        .mul0_valid_i   (mul0_wr_i.valid && mul0_wr_i.context_index == Index),
        .mul0_dst_i     (mul0_wr_i.dst),
        .mul0_data_i    (ProductWidth'(mul0_wr_i.data)),
        .mul1_valid_i   (mul1_wr_i.valid && mul1_wr_i.context_index == Index),
        .mul1_dst_i     (mul1_wr_i.dst),
        .mul1_data_i    (ProductWidth'(mul1_wr_i.data)),
        .alu_valid_i    (alu_wr_i.valid && alu_wr_i.context_index == Index),
        .alu_dst_i      (alu_wr_i.dst),
        .alu_data_i     (alu_wr_i.data),
        .cordic_valid_i (cordic_wr_i.valid && cordic_wr_i.context_index == Index),
        .cordic_dst_i   (cordic_wr_i.dst),
        .cordic_data_i  (AngleWidth'(cordic_wr_i.data)),
        .div_valid_i    (div_wr_i.valid && div_wr_i.context_index == Index),
        .div_dst_i      (div_wr_i.dst),
        .div_data_i     (AngleWidth'(div_wr_i.data)),
        .factor_addr_i  (factor_addr_i),
        .factor_data_o  (bank_factor_data[index]),
        .alu_addr_i     (alu_addr_i),
        .alu_data_o     (bank_alu_data[index]),
        .vector_addr_i  (vector_addr_i),
        .vector_data_o  (bank_vector_data[index]),
        .view_o         (view_o[index])
    );
  end

  // Pick each read port's context
  always_comb begin
    for (int port = 0; port < NumFactorPorts; port++) begin
      factor_data_o[port] = bank_factor_data[factor_context_i[port]][port];
    end
    alu_data_o    = bank_alu_data[alu_context_i];
    vector_data_o = bank_vector_data[vector_context_i];
  end

endmodule
