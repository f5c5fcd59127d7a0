// Loop state array

module cg_tlp_state #(
    localparam int NumChannels  = cg_pkg::NumChannels,
    localparam int ChannelWidth = cg_pkg::ChannelWidth
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                    [ChannelWidth-1:0] rd_channel_i,
    output cg_tlp_pkg::loop_state_t                    rd_state_o,
    input  logic                                       wr_valid_i,
    input  logic                    [ChannelWidth-1:0] wr_channel_i,
    input  cg_tlp_pkg::loop_state_t                    wr_state_i
);

  import cg_tlp_pkg::*;

  // The rate integrators and the rest of the state are two arrays, each below the flop array limit.
  typedef struct packed {
    logic signed [WordWidth-1:0] prop;
    logic signed [RailWidth-1:0] prev_i;
    logic signed [RailWidth-1:0] prev_q;
    logic prev_valid;
  } short_state_t;

  logic signed [NumChannels-1:0][RateWidth-1:0] rate_q;
  short_state_t [NumChannels-1:0] short_q;

  // Write back one channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q  <= '0;
      short_q <= '0;
    end else if (wr_valid_i) begin
      rate_q[wr_channel_i] <= wr_state_i.rate;
      short_q[wr_channel_i] <= '{
          prop: wr_state_i.prop,
          prev_i: wr_state_i.prev_i,
          prev_q: wr_state_i.prev_q,
          prev_valid: wr_state_i.prev_valid
      };
    end
  end

  // Read one channel
  always_comb begin
    rd_state_o.rate       = rate_q[rd_channel_i];
    rd_state_o.prop       = short_q[rd_channel_i].prop;
    rd_state_o.prev_i     = short_q[rd_channel_i].prev_i;
    rd_state_o.prev_q     = short_q[rd_channel_i].prev_q;
    rd_state_o.prev_valid = short_q[rd_channel_i].prev_valid;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Address only existing channels
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid_i |-> wr_channel_i < ChannelWidth'(NumChannels))
  else $error("tlp state: write to channel %0d", wr_channel_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
