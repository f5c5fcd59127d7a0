// Loop coefficient memory

module cg_tlp_coef #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    localparam int CoefWidth = cg_tlp_pkg::CoefWidth,
    localparam int Depth = cg_pkg::NumChannels * cg_tlp_pkg::CoefWordsPerChannel,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tlp_req_i,
    input  logic     [AddrWidth-1:0] tlp_addr_i,
    output logic     [CoefWidth-1:0] tlp_rdata_o,
    input  reg_req_t                 reg_req_i,
    output reg_rsp_t                 reg_rsp_o
);

  import cg_pkg::*;

  localparam int MacroWidth = CG_CFG.macro_width;
  localparam int MacroDepth = CG_CFG.macro_depth;
  localparam int WordsPerChannel = cg_tlp_pkg::CoefWordsPerChannel;
  localparam int WordIndexWidth = $clog2(WordsPerChannel);
  localparam int HostEngineWidth = 4;
  localparam int HostSlotWidth = 4;
  localparam logic [7:0] LastOffset = 8'h7C;
  localparam logic [5:0] BlockTag = 6'b001100;
  localparam int CoefIndexWidth = cg_tlp_pkg::CoefIndexWidth;
  localparam logic [CoefIndexWidth-1:0] ReservedWord = CoefIndexWidth'(cg_tlp_pkg::NumCoefs);

  typedef enum logic [1:0] {
    BusIdle,
    BusRespond
  } bus_state_e;

  bus_state_e state_q;
  logic rsp_error_q;
  logic rsp_read_q;

  logic [HostEngineWidth-1:0] host_engine;
  logic [HostSlotWidth-1:0] host_slot;
  logic [7:0] offset;
  logic decode_ok;
  logic [ChannelWidth-1:0] channel;
  logic [AddrWidth-1:0] host_addr;
  logic host_access;
  logic host_error;
  logic host_reserved;

  logic ram_req;
  logic ram_we;
  logic [AddrWidth-1:0] ram_addr;
  // The spare bits of the macro word are written as zero and never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [MacroWidth-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL

  // Decode engine, slot and word
  assign host_engine = reg_req_i.addr[15:12];
  assign host_slot = reg_req_i.addr[11:8];
  assign offset = reg_req_i.addr[7:0];
  assign decode_ok = reg_req_i.addr[HostAddrWidth-1:14] == BlockTag &&
      host_engine < HostEngineWidth'(NumEngines) && host_slot < HostSlotWidth'(NumSlots) &&
      offset <= LastOffset && offset[1:0] == 2'b00;
  assign channel = ChannelWidth'(host_engine) * ChannelWidth'(NumSlots) + ChannelWidth'(host_slot);
  assign host_addr = {channel, offset[2+:WordIndexWidth]};

  // Serve the host in a cycle the loops leave free
  // The reserved word of a set reads 0 and ignores writes, so it is answered without the memory.
  assign host_error = state_q == BusIdle && reg_req_i.valid && !decode_ok;
  assign host_reserved = state_q == BusIdle && reg_req_i.valid && decode_ok &&
      offset[2+:CoefIndexWidth] == ReservedWord;
  assign host_access = state_q == BusIdle && reg_req_i.valid && decode_ok && !host_reserved &&
      !tlp_req_i;

  assign ram_req = tlp_req_i || host_access;
  assign ram_we = !tlp_req_i && reg_req_i.write;
  assign ram_addr = tlp_req_i ? tlp_addr_i : host_addr;

  cg_ram_sp #(
      .Depth(MacroDepth),
      .Width(MacroWidth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i ($clog2(MacroDepth)'(ram_addr)),
      .wdata_i(MacroWidth'(reg_req_i.wdata[CoefWidth-1:0])),
      .rdata_o(ram_rdata)
  );

  assign tlp_rdata_o = ram_rdata[CoefWidth-1:0];

  // Answer one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= BusIdle;
      rsp_error_q <= 1'b0;
      rsp_read_q  <= 1'b0;
    end else if (host_access || host_error || host_reserved) begin
      state_q     <= BusRespond;
      rsp_error_q <= host_error;
      rsp_read_q  <= host_access && !reg_req_i.write;
    end else if (state_q == BusRespond) begin
      state_q     <= BusIdle;
      rsp_error_q <= 1'b0;
      rsp_read_q  <= 1'b0;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = state_q == BusRespond;
    reg_rsp_o.error = rsp_error_q;
    reg_rsp_o.rdata = rsp_read_q ? HostDataWidth'(ram_rdata[CoefWidth-1:0]) : '0;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold the request until it is answered
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("tlp coef: register request changed before its answer");

  // Answer every request exactly once
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> reg_req_i.valid)
  else $error("tlp coef: answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |=> !reg_rsp_o.ready)
  else $error("tlp coef: answer longer than one cycle");

  // Never let the host take the port from the loops
  assert property (@(posedge clk) disable iff (!rst_n) tlp_req_i |-> !host_access)
  else $error("tlp coef: host access in a loop read cycle");

  // Keep loop reads inside the coefficient area
  assert property (@(posedge clk) disable iff (!rst_n) ram_req |-> ram_addr < AddrWidth'(Depth))
  else $error("tlp coef: address %0d beyond the coefficients", ram_addr);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
