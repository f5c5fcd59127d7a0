// Global registers and interrupt

module cg_host_global #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    input  logic     [cg_pkg::IrqBits-1:0] irq_evt_i,
    output logic                           irq_o
);

  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int OffsetWidth = 8;

  // Register offsets
  localparam logic [OffsetWidth-1:0] OffsetId = 8'h00;
  localparam logic [OffsetWidth-1:0] OffsetVersion = 8'h04;
  localparam logic [OffsetWidth-1:0] OffsetConfig = 8'h08;
  localparam logic [OffsetWidth-1:0] OffsetIrqStatus = 8'h10;
  localparam logic [OffsetWidth-1:0] OffsetIrqEnable = 8'h14;

  // Constant contents
  localparam logic [DataWidth-1:0] IdValue = 32'h4347_4E31;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataWidth-1:0] ConfigValue = {
    16'(cg_pkg::CG_CFG.update_delay),
    4'(cg_pkg::NumSlots),
    4'(cg_pkg::NumEngines),
    8'(cg_pkg::NumChannels)
  };

  logic                       request;
  logic [    OffsetWidth-1:0] offset;
  logic                       known;
  logic [      DataWidth-1:0] read_data;
  logic                       status_write;
  logic                       enable_write;
  logic [cg_pkg::IrqBits-1:0] status_clear;

  logic                       ready_q;
  logic                       error_q;
  logic [      DataWidth-1:0] rdata_q;
  logic [cg_pkg::IrqBits-1:0] status_q;
  logic [cg_pkg::IrqBits-1:0] enable_q;
  logic                       irq_q;

  // Answer one cycle after valid
  assign request = reg_req_i.valid & ~ready_q;
  assign offset  = reg_req_i.addr[OffsetWidth-1:0];

  // Decode the offset
  always_comb begin
    known     = 1'b1;
    read_data = '0;
    case (offset)
      OffsetId:        read_data = IdValue;
      OffsetVersion:   read_data = VersionValue;
      OffsetConfig:    read_data = ConfigValue;
      OffsetIrqStatus: read_data = DataWidth'(status_q);
      OffsetIrqEnable: read_data = DataWidth'(enable_q);
      default:         known = 1'b0;
    endcase
  end

  assign status_write = request & reg_req_i.write & (offset == OffsetIrqStatus);
  assign enable_write = request & reg_req_i.write & (offset == OffsetIrqEnable);
  assign status_clear = status_write ? reg_req_i.wdata[cg_pkg::IrqBits-1:0] : '0;

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= request;
      if (request) begin
        error_q <= ~known;
        rdata_q <= (reg_req_i.write || !known) ? '0 : read_data;
      end
    end
  end

  // Update status and enable
  // An event on the cycle of a clear wins, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | irq_evt_i;
      if (enable_write) begin
        enable_q <= reg_req_i.wdata[cg_pkg::IrqBits-1:0];
      end
    end
  end

  // Register the interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & enable_q);
    end
  end

  assign irq_o = irq_q;

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_q;
    reg_rsp_o.rdata = rdata_q;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Answer exactly once per request
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> $past(reg_req_i.valid))
  else $error("global block answered without a request");

  // Never lose an event to a clear
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      irq_evt_i
  ) != '0 |-> (status_q & $past(
      irq_evt_i
  )) == $past(
      irq_evt_i
  ))
  else $error("interrupt event lost");

  // Follow status and enable one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq_o == $past(
      |(status_q & enable_q)
  ))
  else $error("irq does not follow IRQ_STATUS & IRQ_ENABLE");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
