// Acquisition non-coherent row

module cg_acq_power #(
    localparam int unsigned InWidth       = cg_acq_pkg::FftOutWidth,
    localparam int unsigned PositionWidth = cg_acq_pkg::FftLog,
    localparam int unsigned ValueWidth    = cg_acq_pkg::CellValueWidth,
    localparam int unsigned PhaseWidth    = cg_acq_pkg::CellPhaseWidth,
    localparam int unsigned BinWidth      = cg_acq_pkg::CellBinWidth,
    localparam int unsigned NoiseWidth    = cg_acq_pkg::NoiseWidth
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear_i,
    input  logic                                  first_i,
    input  logic                                  last_i,
    input  logic              [   PhaseWidth-1:0] offset_i,
    input  logic              [   PhaseWidth-1:0] period_i,
    input  logic signed       [     BinWidth-1:0] bin_i,
    input  logic                                  valid_i,
    input  logic              [PositionWidth-1:0] lag_i,
    input  logic signed       [      InWidth-1:0] re_i,
    input  logic signed       [      InWidth-1:0] im_i,
    output logic                                  cell_valid_o,
    output cg_acq_pkg::cell_t                     cell_o,
    output logic              [   NoiseWidth-1:0] noise_o,
    output logic                                  idle_o
);

  localparam int unsigned Lags = cg_acq_pkg::SamplesPerMs;
  localparam int unsigned RowDepth = 4096;
  localparam int unsigned RowAddrWidth = 12;
  localparam int unsigned HalfWidth = InWidth / 2;
  localparam int unsigned PowerShift = cg_acq_pkg::PowerShift;
  localparam int unsigned SquareWidth = 2 * InWidth;
  localparam int unsigned Stages = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueWidth = $clog2(QueueDepth + 1);
  localparam logic [ValueWidth-1:0] Top = '1;

  typedef struct packed {
    logic [RowAddrWidth-1:0] lag;
    logic [ValueWidth-1:0]   value;
  } write_t;

  logic        [     Stages-1:0]                   valid_q;
  logic        [     Stages-1:0][RowAddrWidth-1:0] lag_q;
  logic                                            first_q;
  logic        [     Stages-1:0]                   last_q;
  logic                                            used;
  logic                                            read;
  logic        [ ValueWidth-1:0]                   row_data;
  logic        [ ValueWidth-1:0]                   previous_q;
  logic signed [  HalfWidth-1:0]                   re_high_q;
  logic signed [  HalfWidth-1:0]                   im_high_q;
  logic        [  HalfWidth-1:0]                   re_low_q;
  logic        [  HalfWidth-1:0]                   im_low_q;
  logic        [SquareWidth-1:0]                   high_q;
  logic signed [SquareWidth-1:0]                   cross_q;
  logic        [SquareWidth-1:0]                   low_q;
  logic        [SquareWidth-1:0]                   square_q;
  logic        [ ValueWidth-1:0]                   power;
  logic        [   ValueWidth:0]                   total;
  logic        [ ValueWidth-1:0]                   value_q;
  write_t      [ QueueDepth-1:0]                   queue_q;
  logic        [ QueueWidth-1:0]                   queued_q;
  logic                                            write;
  logic                                            push;
  logic signed [   PhaseWidth:0]                   phase;

  // Keep the lags in use, 0 to 4,091
  assign used = valid_i && lag_i < PositionWidth'(Lags);
  assign read = used && !first_i;

  // Track each lag down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], used};
    end
  end

  always_ff @(posedge clk) begin
    lag_q   <= {lag_q[Stages-2:0], RowAddrWidth'(lag_i)};
    first_q <= first_i;
    last_q  <= {last_q[Stages-2:0], last_i};
  end

  // Square each rail from the halves of its magnitude
  // A 24-bit square is split into three 12-bit products to fit the cycle.
  always_ff @(posedge clk) begin
    re_high_q <= $signed(re_i[InWidth-1:HalfWidth]);
    im_high_q <= $signed(im_i[InWidth-1:HalfWidth]);
    re_low_q  <= re_i[HalfWidth-1:0];
    im_low_q  <= im_i[HalfWidth-1:0];
  end

  always_ff @(posedge clk) begin
    high_q <= SquareWidth'(re_high_q * re_high_q) + SquareWidth'(im_high_q * im_high_q);
    cross_q <= SquareWidth'(re_high_q * $signed(
        {1'b0, re_low_q}
    )) + SquareWidth'(im_high_q * $signed(
        {1'b0, im_low_q}
    ));
    low_q <= SquareWidth'(re_low_q * re_low_q) + SquareWidth'(im_low_q * im_low_q);
  end

  always_ff @(posedge clk) begin
    square_q <= (high_q << (2 * HalfWidth)) + SquareWidth'(cross_q <<< (HalfWidth + 1)) + low_q;
  end

  // Read the row value of the lag
  // Capture it in the cycle after the read, before a queued write can
  // overwrite the macro output.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      previous_q <= first_q ? '0 : row_data;
    end
  end

  // Add the block to the row, saturating at the top
  assign power = (square_q >> PowerShift) > SquareWidth'(Top) ? Top :
      ValueWidth'(square_q >> PowerShift);
  assign total = (ValueWidth + 1)'(previous_q) + (ValueWidth + 1)'(power);

  always_ff @(posedge clk) begin
    value_q <= total[ValueWidth] ? Top : total[ValueWidth-1:0];
  end

  // Queue the row writes into the cycles without a read
  assign push  = valid_q[Stages-1] && !last_q[Stages-1];
  assign write = queued_q != '0 && !read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + QueueWidth'(push) - QueueWidth'(write);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int e = 0; e < QueueDepth - 1; e++) begin
        queue_q[e] <= queue_q[e+1];
      end
    end
    if (push) begin
      queue_q[queued_q-QueueWidth'(write)] <= '{lag: lag_q[Stages-1], value: value_q};
    end
  end

  cg_ram_sp #(
      .Depth(RowDepth),
      .Width(ValueWidth)
  ) u_row (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (read || write),
      .we_i   (!read),
      .addr_i (read ? RowAddrWidth'(lag_i) : queue_q[0].lag),
      .wdata_i(queue_q[0].value),
      .rdata_o(row_data)
  );

  // Date the cell in code phase, (offset - lag) modulo the period
  assign phase = $signed((PhaseWidth + 1)'(offset_i)) - $signed((PhaseWidth + 1)'(lag_q[Stages-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_o <= 1'b0;
      noise_o      <= '0;
    end else begin
      cell_valid_o <= valid_q[Stages-1] && last_q[Stages-1];
      if (clear_i) begin
        noise_o <= '0;
      end else if (valid_q[Stages-1] && last_q[Stages-1]) begin
        noise_o <= noise_o + NoiseWidth'(value_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    cell_o.value <= value_q;
    cell_o.phase <= phase < 0 ? PhaseWidth'(phase + $signed(
        (PhaseWidth + 1)'(period_i)
    )) : PhaseWidth'(phase);
    cell_o.bin <= bin_i;
  end

  assign idle_o = valid_q == '0 && queued_q == '0;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // The write queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) queued_q <= QueueWidth'(QueueDepth))
  else $error("cg_acq_power: write queue overflow");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
