// Replica tap position

module cg_replica_tap_pos #(
    localparam int TapOffsetWidth = cg_pkg::TapOffsetWidth,
    localparam int MsInCodeWidth  = cg_pkg::MsInCodeWidth,
    localparam int Mod33Width     = cg_pkg::Mod33Width,
    localparam int SubchipWidth   = 6,
    localparam int WordBitWidth   = 5,
    localparam int WindowBitWidth = 7,
    localparam int PeriodWidth    = 2
) (
    input  logic        [  WordBitWidth-1:0] chip_low_i,
    input  logic        [  SubchipWidth-1:0] subchip_i,
    input  logic signed [TapOffsetWidth-1:0] offset_i,
    input  logic        [ MsInCodeWidth-1:0] code_ms_i,
    input  logic        [    Mod33Width-1:0] mod33_i,
    input  logic                             chip_first_i,
    input  logic                             chip_second_i,
    input  logic                             chip_last_i,
    input  logic                             chip_penultimate_i,
    output logic        [WindowBitWidth-1:0] window_bit_o,
    output logic        [  SubchipWidth-1:0] subchip_o,
    output logic        [    Mod33Width-1:0] mask_index_o,
    output logic        [   PeriodWidth-1:0] period_o
);

  localparam int SumWidth = SubchipWidth + 3;
  localparam int StepWidth = 3;
  localparam int BitSumWidth = WindowBitWidth + 1;
  localparam int MaskLen = cg_pkg::MaskLen;
  localparam logic [PeriodWidth-1:0] PeriodPrev = 2'd0;
  localparam logic [PeriodWidth-1:0] PeriodCur = 2'd1;
  localparam logic [PeriodWidth-1:0] PeriodNext = 2'd2;

  logic signed [   SumWidth-1:0] sum;
  logic signed [  StepWidth-1:0] step;
  logic                          wrap_forward;
  logic                          wrap_back;
  logic signed [BitSumWidth-1:0] bit_sum;
  logic signed [BitSumWidth-1:0] mask_sum;

  // Add the offset to the top six fraction bits
  assign sum = $signed({3'b000, subchip_i}) + SumWidth'(offset_i);
  assign step = sum[SumWidth-1-:StepWidth];
  assign subchip_o = sum[SubchipWidth-1:0];

  // Detect a tap beyond either end of the code
  assign wrap_forward = (step == 3'sd1 && chip_last_i)
      || (step == 3'sd2 && (chip_last_i || chip_penultimate_i));
  assign wrap_back = (step == -3'sd1 && chip_first_i)
      || (step == -3'sd2 && (chip_first_i || chip_second_i));

  // Locate the chip in the three-word window
  // The last word of a code is short by code_ms chips, so a tap that wraps skips them.
  always_comb begin
    bit_sum = BitSumWidth'(32) + BitSumWidth'(chip_low_i) + BitSumWidth'(step);
    if (wrap_forward) begin
      bit_sum = bit_sum + BitSumWidth'(code_ms_i);
    end else if (wrap_back) begin
      bit_sum = bit_sum - BitSumWidth'(code_ms_i);
    end
  end

  assign window_bit_o = bit_sum[WindowBitWidth-1:0];

  // Move the mask index with the chip
  always_comb begin
    mask_sum = BitSumWidth'(mod33_i) + BitSumWidth'(step);
    if (mask_sum >= BitSumWidth'(MaskLen)) begin
      mask_sum = mask_sum - BitSumWidth'(MaskLen);
    end else if (mask_sum < 0) begin
      mask_sum = mask_sum + BitSumWidth'(MaskLen);
    end
  end

  assign mask_index_o = mask_sum[Mod33Width-1:0];

  // Pick the code period of the tap
  always_comb begin
    if (wrap_forward) begin
      period_o = PeriodNext;
    end else if (wrap_back) begin
      period_o = PeriodPrev;
    end else begin
      period_o = PeriodCur;
    end
  end

endmodule
