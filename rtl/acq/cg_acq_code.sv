// Acquisition code samples

module cg_acq_code #(
    parameter  type         acq_req_t     = cg_pkg::cg_acq_rd_req_t,
    parameter  type         acq_rsp_t     = cg_pkg::cg_acq_rd_rsp_t,
    localparam int unsigned ChannelWidth  = cg_pkg::ChannelWidth,
    localparam int unsigned BlockWidth    = cg_pkg::MsInCodeWidth,
    localparam int unsigned MaskLen       = cg_pkg::MaskLen,
    localparam int unsigned EngineWidth   = cg_pkg::EngineWidth,
    localparam int unsigned PositionWidth = cg_acq_pkg::FftLog,
    localparam int unsigned SampleWidth   = cg_acq_pkg::FftInWidth
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start_i,
    input  logic     [ChannelWidth-1:0] channel_i,
    input  logic     [  BlockWidth-1:0] block_i,
    input  logic     [     MaskLen-1:0] blank_i,
    output logic                        busy_o,
    output acq_req_t                    rd_req_o,
    output logic     [ EngineWidth-1:0] rd_engine_o,
    input  acq_rsp_t                    rd_rsp_i,
    output logic                        valid_o,
    input  logic                        ready_i,
    output logic     [ SampleWidth-1:0] sample_o,
    output logic                        last_o
);

  localparam int unsigned ChipsPerMs = cg_pkg::ChipsPerMs;
  localparam int unsigned Points = cg_acq_pkg::FftPoints;
  localparam int unsigned CodeSamples = 4 * ChipsPerMs;
  localparam int unsigned ChipWidth = cg_pkg::ChipWidth;
  localparam int unsigned WordWidth = cg_pkg::CodeWordWidth;
  localparam int unsigned SlotWidth = cg_pkg::SlotWidth;
  localparam int unsigned NumSlots = cg_pkg::NumSlots;
  localparam int unsigned Depth = 2;
  localparam logic [SampleWidth-1:0] One = SampleWidth'(16384);

  logic                             active_q;
  logic [    EngineWidth-1:0]       engine_q;
  logic [      SlotWidth-1:0]       slot_q;
  logic [  PositionWidth-1:0]       position_q;
  logic [      ChipWidth-1:0]       chip_q;
  logic [$clog2(MaskLen)-1:0]       mask_position_q;
  logic [      WordWidth-1:0]       next_word_q;
  logic [      WordWidth-1:0]       last_word_q;
  logic                             fetching_q;
  logic                             outstanding_q;
  logic [          Depth-1:0][31:0] fifo_q;
  logic [$clog2(Depth+1)-1:0]       fill_q;
  logic                             in_code;
  logic                             take;
  logic                             pop;
  logic                             push;
  logic                             issue;
  logic                             code_bit;
  logic                             sub_negative;

  // Find the engine of the channel by comparison
  logic [    EngineWidth-1:0]       channel_engine;
  always_comb begin
    channel_engine = '0;
    for (int e = 1; e < cg_pkg::NumEngines; e++) begin
      if (channel_i >= ChannelWidth'(e * NumSlots)) begin
        channel_engine = EngineWidth'(e);
      end
    end
  end

  // Start a block at its first chip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      engine_q        <= '0;
      slot_q          <= '0;
      position_q      <= '0;
      chip_q          <= '0;
      mask_position_q <= '0;
      next_word_q     <= '0;
      last_word_q     <= '0;
      fetching_q      <= 1'b0;
    end else if (start_i) begin
      active_q        <= 1'b1;
      engine_q        <= channel_engine;
      slot_q          <= SlotWidth'(channel_i - ChannelWidth'(channel_engine * NumSlots));
      position_q      <= '0;
      chip_q          <= ChipWidth'(block_i * ChipsPerMs);
      mask_position_q <= '0;
      next_word_q     <= WordWidth'((block_i * ChipsPerMs) >> 5);
      last_word_q     <= WordWidth'((block_i * ChipsPerMs + ChipsPerMs - 1) >> 5);
      fetching_q      <= 1'b1;
    end else begin
      if (issue && rd_rsp_i.ready) begin
        next_word_q <= next_word_q + 1'b1;
        if (next_word_q == last_word_q) begin
          fetching_q <= 1'b0;
        end
      end
      if (take) begin
        position_q <= position_q + 1'b1;
        if (in_code && position_q[1:0] == 2'd3) begin
          chip_q <= chip_q + 1'b1;
          mask_position_q <= mask_position_q == ($bits(
              mask_position_q
          ))'(MaskLen - 1) ? '0 : mask_position_q + 1'b1;
        end
        if (position_q == PositionWidth'(Points - 1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Fetch the words ahead of the samples
  // A word is requested only when the buffer has room for it and every
  // word already requested, because the port cannot be stalled on return.
  assign issue = active_q && fetching_q && !outstanding_q && fill_q < ($bits(
      fill_q
  ))'(Depth) && !start_i;
  assign rd_req_o = '{valid: issue, slot: slot_q, word: next_word_q};
  assign rd_engine_o = engine_q;
  assign push = rd_rsp_i.valid && outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (start_i) begin
      outstanding_q <= 1'b0;
    end else if (issue && rd_rsp_i.ready) begin
      outstanding_q <= 1'b1;
    end else if (push) begin
      outstanding_q <= 1'b0;
    end
  end

  // Keep the fetched words in order
  assign pop = take && in_code && position_q[1:0] == 2'd3 &&
      (chip_q[4:0] == 5'd31 || position_q == PositionWidth'(CodeSamples - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (start_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_q + ($bits(fill_q))'(push) - ($bits(fill_q))'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      fifo_q[0] <= fifo_q[1];
    end
    if (push) begin
      fifo_q[(fill_q-($bits(fill_q))'(pop))] <= rd_rsp_i.data;
    end
  end

  // Form the BOC(1,1) sample, zero on blanked chips and after the code
  // A block starts at chip 1,023 b, a multiple of 33, so the mask position
  // restarts with every block.
  assign in_code = position_q < PositionWidth'(CodeSamples);
  assign code_bit = fifo_q[0][chip_q[4:0]];
  assign sub_negative = position_q[1];
  assign valid_o = active_q && (!in_code || fill_q != '0);
  assign take = valid_o && ready_i;
  assign sample_o = !in_code || blank_i[mask_position_q] ? '0 : (code_bit ^ sub_negative) ? -One : One;
  assign last_o = position_q == PositionWidth'(Points - 1);
  assign busy_o = active_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never return more words than requested
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_i.valid |-> outstanding_q)
  else $error("cg_acq_code: unexpected read data");

  // Keep the mask position inside the mask
  assert property (@(posedge clk) disable iff (!rst_n) mask_position_q < ($bits(
      mask_position_q
  ))'(MaskLen))
  else $error("cg_acq_code: mask position out of range");

  // Never read past the fetched words
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fill_q != '0)
  else $error("cg_acq_code: sample without its code word");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
