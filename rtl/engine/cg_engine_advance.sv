// NCO advance of one sample

module cg_engine_advance #(
    localparam int MsInCodeWidth = cg_pkg::MsInCodeWidth,
    localparam int DumpMsWidth = cg_pkg::DumpMsWidth,
    localparam int OverlayLenWidth = cg_pkg::OverlayLenWidth
) (
    input  cg_engine_pkg::cg_nco_t                       nco_i,
    input  logic                                         run_i,
    input  logic                                         code_carry_i,
    input  logic                   [               31:0] code_frac_i,
    input  logic signed            [               31:0] carr_freq_i,
    input  logic                   [  MsInCodeWidth-1:0] code_ms_i,
    input  logic                   [    DumpMsWidth-1:0] dump_ms_i,
    input  logic                   [OverlayLenWidth-1:0] overlay_len_i,
    output cg_engine_pkg::cg_nco_t                       nco_o,
    output logic signed            [                1:0] cycles_adjust_o
);

  import cg_pkg::*;

  localparam int OverlaySumWidth = OverlayLenWidth + 1;
  localparam logic [ChipInMsWidth-1:0] LastChipInMs = ChipInMsWidth'(ChipsPerMs - 1);
  localparam logic [Mod33Width-1:0] LastMaskIndex = Mod33Width'(MaskLen - 1);
  localparam logic [DumpMsWidth-1:0] MsCountMax = '1;

  logic                       carr_carry;
  logic [               31:0] carr_phase;
  logic                       boundary;
  logic                       epoch;
  logic [  MsInCodeWidth-1:0] ms_next;
  logic [    DumpMsWidth-1:0] ms_count_next;
  logic [               31:0] period_next;
  logic [OverlaySumWidth-1:0] overlay_next;

  // Advance the carrier phase
  assign {carr_carry, carr_phase} = {1'b0, nco_i.carr_phase} + {1'b0, carr_freq_i};

  // Find the millisecond boundary and the code epoch
  assign boundary = code_carry_i && nco_i.chip_in_ms == LastChipInMs;
  assign ms_next = nco_i.ms_in_code + MsInCodeWidth'(1);
  assign epoch = boundary && ms_next == code_ms_i;
  assign ms_count_next = nco_i.ms_count == MsCountMax ? MsCountMax
      : nco_i.ms_count + DumpMsWidth'(1);
  assign period_next = nco_i.period_count + 32'd1;
  assign overlay_next = OverlaySumWidth'(nco_i.overlay_index) + OverlaySumWidth'(1);

  always_comb begin
    nco_o = nco_i;
    nco_o.dump_due = 1'b0;
    cycles_adjust_o = '0;

    if (run_i) begin
      nco_o.carr_phase = carr_phase;
      cycles_adjust_o  = $signed({1'b0, carr_carry}) - $signed({1'b0, carr_freq_i[31]});
      nco_o.code_frac  = code_frac_i;

      // Step the chip counters
      if (code_carry_i) begin
        nco_o.chip = nco_i.chip + ChipWidth'(1);
        nco_o.chip_in_ms = nco_i.chip_in_ms + ChipInMsWidth'(1);
        nco_o.mod33 = nco_i.mod33 == LastMaskIndex ? '0 : nco_i.mod33 + Mod33Width'(1);
      end

      // Close the millisecond
      // A boundary that a step back has uncovered was counted before, so it is passed without a
      // count or a dump.
      if (boundary) begin
        nco_o.chip_in_ms = '0;
        nco_o.mod33 = '0;
        nco_o.ms_in_code = ms_next;
        nco_o.rewound = 1'b0;
        if (!nco_i.rewound) begin
          nco_o.ms_count = ms_count_next;
          nco_o.dump_due = ms_count_next >= dump_ms_i
              || (epoch && DumpMsWidth'(code_ms_i) >= dump_ms_i);
        end
      end

      // Close the code period
      if (epoch) begin
        nco_o.ms_in_code = '0;
        nco_o.chip = '0;
        nco_o.period_count = period_next;
        nco_o.overlay_index = overlay_next == OverlaySumWidth'(overlay_len_i) ? '0
            : OverlayIndexWidth'(overlay_next);
      end
    end
  end

endmodule
