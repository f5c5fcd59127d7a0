// Loop state array

module cg_tlp_state #(
    localparam int NumChannels  = cg_pkg::NumChannels,
    localparam int ChannelWidth = cg_pkg::ChannelWidth
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    output logic                                       ready_o,
    input  logic                                       rd_valid_i,
    input  logic                    [ChannelWidth-1:0] rd_channel_i,
    output cg_tlp_pkg::loop_state_t                    rd_state_o,
    input  logic                                       wr_valid_i,
    input  logic                    [ChannelWidth-1:0] wr_channel_i,
    input  cg_tlp_pkg::loop_state_t                    wr_state_i
);

  import cg_tlp_pkg::*;

  localparam int RamDepth = 64;

  logic clearing_q;
  logic [ChannelWidth-1:0] clear_row_q;
  logic ram_req;
  logic ram_we;
  logic [ChannelWidth-1:0] ram_channel;
  loop_state_t ram_wdata;

  // Clear the rows after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      clearing_q  <= clear_row_q != ChannelWidth'(NumChannels - 1);
    end
  end

  assign ready_o = !clearing_q;

  // Share the port
  // The read comes one cycle ahead of the load and the write at retirement, which the program
  // places in another phase of the frame.
  assign ram_req = clearing_q || rd_valid_i || wr_valid_i;
  assign ram_we = clearing_q || wr_valid_i;
  assign ram_channel = clearing_q ? clear_row_q : wr_valid_i ? wr_channel_i : rd_channel_i;
  assign ram_wdata = clearing_q ? '0 : wr_state_i;

  cg_ram_sp #(
      .Depth     (NumChannels),
      .Width     ($bits(loop_state_t)),
      .MacroDepth(RamDepth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_channel),
      .wdata_i(ram_wdata),
      .rdata_o(rd_state_o)
  );

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Address only existing channels, one access per cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid_i |-> wr_channel_i < ChannelWidth'(NumChannels))
  else $error("tlp state: write to channel %0d", wr_channel_i);

  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid_i && (wr_valid_i || clearing_q)))
  else $error("tlp state: read meets a write");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
