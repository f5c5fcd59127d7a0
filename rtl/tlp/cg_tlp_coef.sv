// Loop coefficient memory

module cg_tlp_coef #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    parameter type hold_t = cg_pkg::cg_coef_hold_t,
    parameter type uses_t = cg_pkg::cg_coef_uses_t,
    parameter type use_t = cg_pkg::cg_coef_use_t,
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
    output reg_rsp_t                 reg_rsp_o,
    input  hold_t                    hold_i,
    input  uses_t                    emit_i,
    input  use_t                     done_i
);

  import cg_pkg::*;

  localparam int MacroWidth = CG_CFG.macro_width;
  localparam int MacroDepth = CG_CFG.macro_depth;
  localparam int WordsPerChannel = cg_tlp_pkg::CoefWordsPerChannel;
  localparam int WordIndexWidth = $clog2(WordsPerChannel);
  localparam int HostEngineWidth = 4;
  localparam int HostSlotWidth = 4;
  localparam logic [7:0] LastOffset = 8'h7C;
  localparam logic [7:0] StatusOffset = 8'h80;
  localparam int BankBit = WordIndexWidth - 1;
  localparam int InFlightWidth = 3;
  localparam int NumBanks = NumCoefBanks;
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
  logic rsp_status_q;
  logic [NumBanks-1:0] rsp_busy_q;

  logic [NumChannels-1:0][NumBanks-1:0][InFlightWidth-1:0] in_flight_q;
  logic [NumChannels-1:0][NumBanks-1:0] busy;
  logic [NumChannels-1:0][NumBanks-1:0] emit;
  logic [NumChannels-1:0][NumBanks-1:0] done;

  logic [HostEngineWidth-1:0] host_engine;
  logic [HostSlotWidth-1:0] host_slot;
  logic [7:0] offset;
  logic tag_ok;
  logic decode_ok;
  logic host_status;
  logic host_busy;
  logic host_bank;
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
  assign tag_ok = reg_req_i.addr[HostAddrWidth-1:14] == BlockTag &&
      host_engine < HostEngineWidth'(NumEngines) && host_slot < HostSlotWidth'(NumSlots);
  assign decode_ok = tag_ok && offset <= LastOffset && offset[1:0] == 2'b00;
  assign channel = ChannelWidth'(host_engine) * ChannelWidth'(NumSlots) + ChannelWidth'(host_slot);
  assign host_addr = {channel, offset[2+:WordIndexWidth]};
  assign host_bank = offset[2+BankBit];

  // Count the dumps in flight on each bank
  // A channel has at most one dump in flight in normal operation, and the assertions below
  // check that the count never wraps. The busy state is not registered, so a dump emitted or
  // finished in one cycle counts from the next, in step with the engine's own registers.
  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      assign emit[c][b] = emit_i[c/NumSlots].valid &&
          emit_i[c/NumSlots].channel == ChannelWidth'(c) && emit_i[c/NumSlots].coef_bank == 1'(b);
      assign done[c][b] = done_i.valid && done_i.channel == ChannelWidth'(c) &&
          done_i.coef_bank == 1'(b);
      assign busy[c][b] = hold_i[c][b] || in_flight_q[c][b] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int b = 0; b < NumBanks; b++) begin
          in_flight_q[c][b] <= in_flight_q[c][b] + InFlightWidth'(emit[c][b]) -
              InFlightWidth'(done[c][b]);
        end
      end
    end
  end

  // Serve the host in a cycle the loops leave free
  // The reserved word of a set reads 0 and ignores writes, so it is answered without the memory.
  // A write to a busy bank is refused before the reserved word is recognized.
  assign host_status = state_q == BusIdle && reg_req_i.valid && tag_ok && offset == StatusOffset;
  assign host_error = state_q == BusIdle && reg_req_i.valid && !decode_ok && !host_status;
  assign host_busy = state_q == BusIdle && reg_req_i.valid && decode_ok && reg_req_i.write &&
      busy[channel][host_bank];
  assign host_reserved = state_q == BusIdle && reg_req_i.valid && decode_ok && !host_busy &&
      offset[2+:CoefIndexWidth] == ReservedWord;
  assign host_access = state_q == BusIdle && reg_req_i.valid && decode_ok && !host_busy &&
      !host_reserved && !tlp_req_i;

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
      state_q      <= BusIdle;
      rsp_error_q  <= 1'b0;
      rsp_read_q   <= 1'b0;
      rsp_status_q <= 1'b0;
      rsp_busy_q   <= '0;
    end else if (host_access || host_error || host_reserved || host_busy || host_status) begin
      state_q      <= BusRespond;
      rsp_error_q  <= host_error || host_busy;
      rsp_read_q   <= host_access && !reg_req_i.write;
      rsp_status_q <= host_status && !reg_req_i.write;
      rsp_busy_q   <= host_status ? busy[channel] : '0;
    end else if (state_q == BusRespond) begin
      state_q      <= BusIdle;
      rsp_error_q  <= 1'b0;
      rsp_read_q   <= 1'b0;
      rsp_status_q <= 1'b0;
      rsp_busy_q   <= '0;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = state_q == BusRespond;
    reg_rsp_o.error = rsp_error_q;
    if (rsp_read_q) begin
      reg_rsp_o.rdata = HostDataWidth'(ram_rdata[CoefWidth-1:0]);
    end else if (rsp_status_q) begin
      reg_rsp_o.rdata = HostDataWidth'(rsp_busy_q);
    end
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

  // Write no busy bank, and read only banks that a dump holds
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_req && ram_we |-> !busy[ram_addr[AddrWidth-1:WordIndexWidth]][ram_addr[BankBit]])
  else
    $error(
        "tlp coef: write to busy bank %0d of channel %0d",
        ram_addr[BankBit],
        ram_addr[AddrWidth-1:WordIndexWidth]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   tlp_req_i |-> busy[tlp_addr_i[AddrWidth-1:WordIndexWidth]][tlp_addr_i[BankBit]])
  else
    $error(
        "tlp coef: loop read of bank %0d of channel %0d, which no dump holds",
        tlp_addr_i[BankBit],
        tlp_addr_i[AddrWidth-1:WordIndexWidth]
    );

  // Keep the in-flight counts from wrapping
  for (genvar c = 0; c < NumChannels; c++) begin : gen_count_check
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
      assert property (@(posedge clk) disable iff (!rst_n)
                       done[c][b] && !emit[c][b] |-> in_flight_q[c][b] != '0)
      else $error("tlp coef: channel %0d finished a dump on bank %0d that was not in flight", c, b);

      assert property (@(posedge clk) disable iff (!rst_n)
                       emit[c][b] && !done[c][b] |-> ~in_flight_q[c][b] != '0)
      else $error("tlp coef: too many dumps of channel %0d in flight on bank %0d", c, b);
    end
  end

  // Keep loop reads inside the coefficient area
  assert property (@(posedge clk) disable iff (!rst_n) ram_req |-> ram_addr < AddrWidth'(Depth))
  else $error("tlp coef: address %0d beyond the coefficients", ram_addr);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
