// Reserved register block

module cg_reg_reserved #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    // Waive the request fields, which a reserved block never reads.
    // verilator lint_off UNUSEDSIGNAL
    input  reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t reg_rsp_o
);

  logic ready_q;

  // Answer every access with an error one cycle after valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= reg_req_i.valid & ~ready_q;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = ready_q;
  end

endmodule
