// Replica generator

module cg_replica #(
    parameter type req_t        = cg_pkg::cg_rep_req_t,
    parameter type rsp_t        = cg_pkg::cg_rep_rsp_t,
    parameter type refill_req_t = cg_pkg::cg_refill_req_t,
    parameter type refill_rsp_t = cg_pkg::cg_refill_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  req_t        req_i,
    output rsp_t        rsp_o,
    output refill_req_t refill_req_o,
    input  refill_rsp_t refill_rsp_i
);

  localparam int NumTaps = cg_pkg::NumTaps;
  localparam int SlotWidth = cg_pkg::SlotWidth;
  localparam int ChipWidth = cg_pkg::ChipWidth;
  localparam int TapOffsetWidth = cg_pkg::TapOffsetWidth;
  localparam int Mod33Width = cg_pkg::Mod33Width;
  localparam int OverlayLenWidth = cg_pkg::OverlayLenWidth;
  localparam int MaskLen = cg_pkg::MaskLen;
  localparam int NumPos = 3;
  localparam int PosCur = 1;
  localparam int WordBits = 32;
  localparam int WordBitWidth = 5;
  localparam int WindowBits = NumPos * WordBits;
  localparam int WindowBitWidth = 7;
  localparam int SubchipWidth = 6;
  localparam int FracLowWidth = 10;
  localparam int FracWidth = SubchipWidth + FracLowWidth;
  localparam int ProductWidth = FracWidth + 4;
  localparam int PeriodWidth = 2;
  localparam int MsShift = 10;

  // First stage: request as received
  req_t                                                      req_q;
  logic                                                      chip_last_q;
  logic                                                      chip_penultimate_q;

  // First stage: tap positions and window
  logic                                                      move;
  logic                [        ChipWidth-1:0]               code_len;
  logic                                                      chip_first;
  logic                                                      chip_second;
  logic signed         [   TapOffsetWidth-1:0]               offset             [NumTaps];
  logic                [   WindowBitWidth-1:0]               window_bit         [NumTaps];
  logic                [     SubchipWidth-1:0]               subchip            [NumTaps];
  logic                [       Mod33Width-1:0]               mask_index         [NumTaps];
  logic                [      PeriodWidth-1:0]               period             [NumTaps];
  logic                [           NumPos-1:0][WordBits-1:0] pilot;
  logic                [         WordBits-1:0]               data;
  logic                [           NumPos-1:0]               overlay;
  logic                [           NumPos-1:0]               pilot_ready;
  logic                                                      data_ready;
  logic                [           NumPos-1:0]               overlay_ready;
  logic                                                      resync;

  // Second stage: tap positions and window of the sample
  logic                                                      s2_valid_q;
  logic                [        SlotWidth-1:0]               s2_slot_q;
  logic                                                      s2_quiet_q;
  logic                [   WindowBitWidth-1:0]               s2_window_bit_q    [NumTaps];
  logic                [     SubchipWidth-1:0]               s2_subchip_q       [NumTaps];
  logic                [       Mod33Width-1:0]               s2_mask_index_q    [NumTaps];
  logic                [      PeriodWidth-1:0]               s2_period_q        [NumTaps];
  logic                [     FracLowWidth-1:0]               s2_frac_low_q;
  logic                [       WindowBits-1:0]               s2_pilot_q;
  logic                [         WordBits-1:0]               s2_data_q;
  logic                [           NumPos-1:0]               s2_overlay_q;
  logic                [                  1:0]               s2_pilot_sel_q;
  logic                                                      s2_b6_blank_q;
  logic                                                      s2_b6_invert_q;
  logic                [          MaskLen-1:0]               s2_mask_q;
  logic                                                      s2_overlay_wipe_q;

  logic                [2**WindowBitWidth-1:0]               pilot_span;
  logic                [   2**PeriodWidth-1:0]               overlay_span;
  logic                [    2**Mod33Width-1:0]               mask_span;

  // Output stage
  rsp_t                                                      rsp_q;
  cg_pkg::cg_rep_val_t [          NumTaps-1:0]               tap_value;

  // Find the last chips of the code from the incoming request
  // The code length subtract and the compares would sit in front of the tap adders, so they are
  // done a stage early and registered with the request.
  assign code_len = ChipWidth'({req_i.settings.code_ms, MsShift'(0)}) -
      ChipWidth'(req_i.settings.code_ms);

  // Take the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q              <= '0;
      chip_last_q        <= 1'b0;
      chip_penultimate_q <= 1'b0;
    end else begin
      req_q              <= req_i;
      chip_last_q        <= req_i.chip == code_len - ChipWidth'(1);
      chip_penultimate_q <= req_i.chip == code_len - ChipWidth'(2);
    end
  end

  // Find the prompt at the start of the code
  assign chip_first  = req_q.chip == '0;
  assign chip_second = req_q.chip == ChipWidth'(1);

  // Collect the tap offsets
  always_comb begin
    for (int k = 0; k < NumTaps; k++) begin
      offset[k] = '0;
    end
    offset[cg_pkg::TAP_VE] = req_q.settings.off_ve;
    offset[cg_pkg::TAP_E]  = req_q.settings.off_e;
    offset[cg_pkg::TAP_L]  = req_q.settings.off_l;
    offset[cg_pkg::TAP_VL] = req_q.settings.off_vl;
    offset[cg_pkg::TAP_E6] = req_q.settings.off_e6;
    offset[cg_pkg::TAP_L6] = req_q.settings.off_l6;
  end

  // Place every tap
  for (genvar k = 0; k < NumTaps; k++) begin : gen_tap
    cg_replica_tap_pos u_tap_pos (
        .chip_low_i        (req_q.chip[WordBitWidth-1:0]),
        .subchip_i         (req_q.frac[31-:SubchipWidth]),
        .offset_i          (offset[k]),
        .code_ms_i         (req_q.settings.code_ms),
        .mod33_i           (req_q.mod33),
        .chip_first_i      (chip_first),
        .chip_second_i     (chip_second),
        .chip_last_i       (chip_last_q),
        .chip_penultimate_i(chip_penultimate_q),
        .window_bit_o      (window_bit[k]),
        .subchip_o         (subchip[k]),
        .mask_index_o      (mask_index[k]),
        .period_o          (period[k])
    );
  end

  // Track the window of the slot
  // A load arrives on a held sample, so it moves the window although the sample is not correlated.
  assign move = req_q.valid && (req_q.load || !req_q.hold);

  cg_replica_window #(
      .refill_req_t(refill_req_t),
      .refill_rsp_t(refill_rsp_t)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_valid_i  (req_q.valid),
      .move_i         (move),
      .load_i         (req_q.load),
      .overlay_step_i (req_q.overlay_step),
      .slot_i         (req_q.slot),
      .word_i         (req_q.chip[ChipWidth-1:WordBitWidth]),
      .overlay_index_i(req_q.overlay_index),
      .code_ms_i      (req_q.settings.code_ms),
      .overlay_len_i  (req_q.settings.overlay_len),
      .pilot_o        (pilot),
      .data_o         (data),
      .overlay_o      (overlay),
      .pilot_ready_o  (pilot_ready),
      .data_ready_o   (data_ready),
      .overlay_ready_o(overlay_ready),
      .resync_o       (resync),
      .refill_req_o   (refill_req_o),
      .refill_rsp_i   (refill_rsp_i)
  );

  // Register positions, window and settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q        <= 1'b0;
      s2_slot_q         <= '0;
      s2_quiet_q        <= 1'b1;
      s2_frac_low_q     <= '0;
      s2_pilot_q        <= '0;
      s2_data_q         <= '0;
      s2_overlay_q      <= '0;
      s2_pilot_sel_q    <= '0;
      s2_b6_blank_q     <= 1'b0;
      s2_b6_invert_q    <= 1'b0;
      s2_mask_q         <= '0;
      s2_overlay_wipe_q <= 1'b0;
      for (int k = 0; k < NumTaps; k++) begin
        s2_window_bit_q[k] <= '0;
        s2_subchip_q[k]    <= '0;
        s2_mask_index_q[k] <= '0;
        s2_period_q[k]     <= '0;
      end
    end else begin
      s2_valid_q        <= req_q.valid;
      s2_slot_q         <= req_q.slot;
      s2_quiet_q        <= req_q.hold || req_q.load;
      s2_frac_low_q     <= req_q.frac[31-SubchipWidth-:FracLowWidth];
      s2_pilot_q        <= pilot;
      s2_data_q         <= data;
      s2_overlay_q      <= overlay;
      s2_pilot_sel_q    <= req_q.settings.pilot_sel;
      s2_b6_blank_q     <= req_q.settings.b6_blank;
      s2_b6_invert_q    <= req_q.settings.b6_invert;
      s2_mask_q         <= req_q.settings.mask;
      s2_overlay_wipe_q <= req_q.overlay_wipe;
      for (int k = 0; k < NumTaps; k++) begin
        s2_window_bit_q[k] <= window_bit[k];
        s2_subchip_q[k]    <= subchip[k];
        s2_mask_index_q[k] <= mask_index[k];
        s2_period_q[k]     <= period[k];
      end
    end
  end

  // Extend the tables to the full index range
  assign pilot_span = ($bits(pilot_span))'(s2_pilot_q);
  assign overlay_span = ($bits(overlay_span))'(s2_overlay_q);
  assign mask_span = ($bits(mask_span))'(s2_mask_q);

  // Form the replica value of every tap
  always_comb begin
    logic [   FracWidth-1:0] tap_frac;
    logic [ProductWidth-1:0] twelve;
    logic                    code;
    logic                    boc11;
    logic                    boc61;
    logic                    overlay_bit;
    logic                    mask_bit;
    logic                    pilot_boc61;
    logic                    pilot_blank;

    for (int k = 0; k < NumTaps; k++) begin
      tap_frac = {s2_subchip_q[k], s2_frac_low_q};
      twelve = (ProductWidth'(tap_frac) << 3) + (ProductWidth'(tap_frac) << 2);
      boc11 = tap_frac[FracWidth-1];
      boc61 = twelve[FracWidth] ^ s2_b6_invert_q;
      code = pilot_span[s2_window_bit_q[k]];
      overlay_bit = s2_overlay_wipe_q && overlay_span[s2_period_q[k]];
      mask_bit = mask_span[s2_mask_index_q[k]];
      pilot_boc61 = s2_pilot_sel_q[0];
      pilot_blank = s2_pilot_sel_q[1] && (mask_bit != pilot_boc61);

      if (k == int'(cg_pkg::TAP_DP)) begin
        tap_value[k].nonzero  = 1'b1;
        tap_value[k].negative = s2_data_q[s2_window_bit_q[k][WordBitWidth-1:0]] ^ boc11;
      end else if (k >= int'(cg_pkg::TAP_E6)) begin
        tap_value[k].nonzero  = !s2_b6_blank_q || mask_bit;
        tap_value[k].negative = code ^ boc61 ^ overlay_bit;
      end else begin
        tap_value[k].nonzero  = !pilot_blank;
        tap_value[k].negative = code ^ (pilot_boc61 ? boc61 : boc11) ^ overlay_bit;
      end

      // Report a blanked tap as zero, and every tap of an uncorrelated sample
      if (s2_quiet_q || !tap_value[k].nonzero) begin
        tap_value[k] = '0;
      end
    end
  end

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= s2_valid_q;
      rsp_q.slot <= s2_slot_q;
      rsp_q.overlay <= s2_overlay_q[PosCur];
      rsp_q.tap <= tap_value;
    end
  end

  assign rsp_o = rsp_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  logic check_taps;

  assign check_taps = req_q.valid && !req_q.hold && !req_q.load && !resync;

  // Request fields in range
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> req_i.slot < SlotWidth'(
      cg_pkg::NumSlots
  ))
  else $error("replica request for slot %0d", req_i.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   req_q.valid && !req_q.hold |-> req_q.chip < $past(
      code_len
  ) && req_q.mod33 < Mod33Width'(MaskLen) &&
      OverlayLenWidth'(req_q.overlay_index) < req_q.settings.overlay_len)
  else $error("replica position outside the code of slot %0d", req_q.slot);

  // No tap reads a window word still being refilled
  for (genvar k = 0; k < NumTaps; k++) begin : gen_tap_check
    if (k == int'(cg_pkg::TAP_DP)) begin : gen_data
      assert property (@(posedge clk) disable iff (!rst_n) check_taps |-> data_ready)
      else $error("data prompt of slot %0d read a missing word", req_q.slot);
    end else begin : gen_pilot
      assert property (@(posedge clk) disable iff (!rst_n)
                       check_taps |-> pilot_ready[window_bit[k][WindowBitWidth-1:WordBitWidth]])
      else $error("tap %0d of slot %0d read a missing code word", k, req_q.slot);

      assert property (@(posedge clk) disable iff (!rst_n)
                       check_taps && req_q.overlay_wipe |-> overlay_ready[period[k]])
      else $error("tap %0d of slot %0d read a missing overlay bit", k, req_q.slot);
    end
  end

  // Response follows its request by the replica latency
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_i.valid |-> ##(cg_pkg::RepLatency) rsp_o.valid && rsp_o.slot == $past(
      req_i.slot, cg_pkg::RepLatency
  ))
  else $error("replica response out of step");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> $past(
      req_i.valid, cg_pkg::RepLatency
  ))
  else $error("replica response without a request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
