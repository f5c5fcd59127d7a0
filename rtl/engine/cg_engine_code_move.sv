// Code counter move by a phase step

module cg_engine_code_move #(
    localparam int MoveWidth = 4,
    localparam int CodeLenWidth = cg_engine_pkg::CodeLenWidth,
    localparam int OverlayIndexWidth = cg_pkg::OverlayIndexWidth,
    localparam int MsInCodeWidth = cg_pkg::MsInCodeWidth
) (
    input  cg_engine_pkg::cg_nco_t                         nco_i,
    input  logic signed            [        MoveWidth-1:0] move_i,
    input  logic                   [     CodeLenWidth-1:0] code_len_i,
    input  logic                   [    MsInCodeWidth-1:0] code_ms_i,
    input  logic                   [                 31:0] period_up_i,
    input  logic                   [                 31:0] period_down_i,
    input  logic                   [OverlayIndexWidth-1:0] overlay_up_i,
    input  logic                   [OverlayIndexWidth-1:0] overlay_down_i,
    output cg_engine_pkg::cg_nco_t                         nco_o
);

  import cg_pkg::*;

  localparam int MsSumWidth = ChipInMsWidth + 2;
  localparam int ChipSumWidth = CodeLenWidth + 2;
  localparam int MaskSumWidth = Mod33Width + 2;

  logic signed [   MsSumWidth-1:0] ms_chip_sum;
  logic signed [ ChipSumWidth-1:0] chip_sum;
  logic signed [ MaskSumWidth-1:0] mask_sum;
  logic                            ms_back;
  logic                            ms_forward;
  logic                            epoch_back;
  logic                            epoch_forward;
  logic        [MsInCodeWidth-1:0] ms_next;

  // Move the chip within the millisecond
  assign ms_chip_sum = $signed({2'b00, nco_i.chip_in_ms}) + MsSumWidth'(move_i);
  assign ms_back = ms_chip_sum < 0;
  assign ms_forward = ms_chip_sum >= MsSumWidth'(ChipsPerMs);

  // Carry into the millisecond and the code period
  assign ms_next = nco_i.ms_in_code + MsInCodeWidth'(1);
  assign epoch_back = ms_back && nco_i.ms_in_code == '0;
  assign epoch_forward = ms_forward && ms_next == code_ms_i;

  // Move the chip within the code and the mask index
  assign chip_sum = $signed({2'b00, nco_i.chip}) + ChipSumWidth'(move_i);
  assign mask_sum = $signed({2'b00, nco_i.mod33}) + MaskSumWidth'(move_i);

  always_comb begin
    nco_o = nco_i;

    if (ms_back) begin
      nco_o.chip_in_ms = ChipInMsWidth'(ms_chip_sum + MsSumWidth'(ChipsPerMs));
      nco_o.ms_in_code = epoch_back ? code_ms_i - MsInCodeWidth'(1)
          : nco_i.ms_in_code - MsInCodeWidth'(1);
    end else if (ms_forward) begin
      nco_o.chip_in_ms = ChipInMsWidth'(ms_chip_sum - MsSumWidth'(ChipsPerMs));
      nco_o.ms_in_code = epoch_forward ? '0 : ms_next;
    end else begin
      nco_o.chip_in_ms = ChipInMsWidth'(ms_chip_sum);
    end

    if (chip_sum < 0) begin
      nco_o.chip = ChipWidth'(chip_sum + ChipSumWidth'(code_len_i));
    end else if (chip_sum >= $signed({2'b00, code_len_i})) begin
      nco_o.chip = ChipWidth'(chip_sum - ChipSumWidth'(code_len_i));
    end else begin
      nco_o.chip = ChipWidth'(chip_sum);
    end

    if (mask_sum < 0) begin
      nco_o.mod33 = Mod33Width'(mask_sum + MaskSumWidth'(MaskLen));
    end else if (mask_sum >= MaskSumWidth'(MaskLen)) begin
      nco_o.mod33 = Mod33Width'(mask_sum - MaskSumWidth'(MaskLen));
    end else begin
      nco_o.mod33 = Mod33Width'(mask_sum);
    end

    if (epoch_back) begin
      nco_o.period_count  = period_down_i;
      nco_o.overlay_index = overlay_down_i;
    end else if (epoch_forward) begin
      nco_o.period_count  = period_up_i;
      nco_o.overlay_index = overlay_up_i;
    end
  end

endmodule
