// PPS output and event marks

module cg_timebase_marks #(
    localparam int NumEvents   = cg_pkg::NumEvents,
    localparam int SampleWidth = cg_pkg::SampleWidth,
    localparam int DataWidth   = cg_pkg::HostDataWidth,
    localparam int OffsetWidth = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               sample_valid_i,
    input  logic             [SampleWidth-1:0] count_i,
    input  logic                               s1_valid_i,
    input  logic                               s2_valid_i,
    input  logic             [SampleWidth-1:0] strobe_index_i,
    input  logic             [  NumEvents-1:0] event_i,
    input  logic                               accept_i,
    input  logic                               write_i,
    input  logic             [OffsetWidth-1:0] offset_i,
    input  logic             [  DataWidth-1:0] wdata_i,
    output logic             [  DataWidth-1:0] read_data_o,
    output logic                               known_o,
    output logic                               pps_o,
    output logic             [  NumEvents-1:0] mark_valid_o,
    output cg_pkg::cg_mark_t [  NumEvents-1:0] mark_o
);

  localparam int HalfWidth = SampleWidth / 2;
  localparam int CycleWidth = cg_pkg::MarkCycleWidth;
  localparam int CountWidth = cg_pkg::MarkCountWidth;
  localparam logic [CycleWidth-1:0] CycleMax = '1;
  localparam int Interval = cg_pkg::CG_CFG.pacer_interval;
  localparam int PortLatency = cg_pkg::PortLatency;
  localparam int PpsLead = cg_pkg::PpsLead;
  localparam int SyncCycles = 2;

  // Timing of the referred pulse and mark
  // A pulse starts from the strobe PpsLead samples early and waits PpsExtra cycles more, which
  // lands it PortLatency cycles before the strobe of its own sample. A mark waits the port
  // latency less the synchronizer, so it is stamped against the strobes as if it had come
  // PortLatency cycles later.
  localparam int PpsExtra = PpsLead * Interval - PortLatency;
  localparam int RiseSlots = PpsExtra + (1 << CycleWidth);
  localparam int MarkDelay = PortLatency - SyncCycles;

  // Register offsets
  localparam logic [OffsetWidth-1:0] OffsetPpsCtrl = 8'h2C;
  localparam logic [OffsetWidth-1:0] OffsetPpsNextLo = 8'h30;
  localparam logic [OffsetWidth-1:0] OffsetPpsNextHi = 8'h34;
  localparam logic [OffsetWidth-1:0] OffsetPpsPeriod = 8'h38;
  localparam logic [OffsetWidth-1:0] OffsetPpsWidth = 8'h3C;
  localparam logic [OffsetWidth-1:0] OffsetEventCtrl = 8'h40;
  localparam logic [OffsetWidth-1:0] OffsetEvent0Lo = 8'h44;
  localparam logic [OffsetWidth-1:0] OffsetEvent0Hi = 8'h48;
  localparam logic [OffsetWidth-1:0] OffsetEvent0Info = 8'h4C;
  localparam logic [OffsetWidth-1:0] OffsetEvent1Lo = 8'h50;
  localparam logic [OffsetWidth-1:0] OffsetEvent1Hi = 8'h54;
  localparam logic [OffsetWidth-1:0] OffsetEvent1Info = 8'h58;
  localparam logic [OffsetWidth-1:0] OffsetPpsStatus = 8'h5C;
  localparam logic [OffsetWidth-1:0] OffsetPpsInvalidLo = 8'h60;
  localparam logic [OffsetWidth-1:0] OffsetPpsInvalidHi = 8'h64;
  localparam logic [NumEvents-1:0][OffsetWidth-1:0] OffsetEventLo = {
    OffsetEvent1Lo, OffsetEvent0Lo
  };

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [RiseSlots-1:0] rise_t;
  typedef logic [PpsLead-1:0] flight_t;
  typedef logic [MarkDelay-1:0] mark_line_t;

  // PPS schedule
  logic                                              pps_enable_q;
  logic             [CycleWidth-1:0]                 pps_phase_q;
  half_t                                             pps_next_lo_q;
  half_t                                             pps_next_hi_q;
  logic                                              pps_carry_q;
  half_t                                             pps_period_q;
  half_t                                             pps_width_q;
  half_t                                             pps_next_lo_sum;
  logic                                              pps_next_lo_carry;

  // Lead counter, PpsLead samples ahead of the sample counter
  half_t                                             lead_lo_q;
  half_t                                             lead_hi_q;
  logic                                              lead_carry_q;
  logic                                              lead_lo_borrow;
  half_t                                             lead_hi_diff;
  half_t                                             lead_hi_diff_borrow;
  logic                                              pps_lo_eq_q;
  logic                                              pps_hi_eq_q;
  logic                                              pps_borrow_q;
  logic                                              pps_sign_q;
  logic                                              pps_sign_borrow_q;
  logic                                              pps_hit;
  logic                                              pps_skip;

  // PPS pulse
  logic                                              pps_start_q;
  rise_t                                             rise_pending_q;
  rise_t                                             rise_due;
  logic                                              pps_rise;
  logic                                              pps_q;
  half_t                                             width_left_q;

  // PPS check
  logic             [CycleWidth-1:0]                 cycle_q;
  logic                                              gap_q;
  flight_t                                           flight_q;
  flight_t                                           flight_bad_q;
  flight_t                                           flight_bad;
  logic                                              pps_invalid;
  logic                                              invalid_q;
  logic                                              skipped_q;
  half_t                                             invalid_lo_q;
  half_t                                             invalid_hi_q;
  half_t                                             invalid_capture_q;

  // Event marks
  logic             [ NumEvents-1:0]                 event_enable_q;
  logic             [ NumEvents-1:0]                 event_prev_q;
  logic             [ NumEvents-1:0]                 rise;
  mark_line_t       [ NumEvents-1:0]                 mark_line_q;
  logic             [ NumEvents-1:0]                 mark_due;
  logic             [ NumEvents-1:0][CountWidth-1:0] count_q;
  cg_pkg::cg_mark_t [ NumEvents-1:0]                 stamp_q;
  logic             [ NumEvents-1:0]                 mark_valid_q;
  half_t            [ NumEvents-1:0]                 capture_hi_q;
  logic             [ NumEvents-1:0][ DataWidth-1:0] capture_info_q;

  // Count PpsLead samples ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_lo_q    <= half_t'(PpsLead);
      lead_hi_q    <= '0;
      lead_carry_q <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        lead_lo_q    <= lead_lo_q + half_t'(1);
        lead_carry_q <= &lead_lo_q;
      end
      if (s1_valid_i && lead_carry_q) begin
        lead_hi_q <= lead_hi_q + half_t'(1);
      end
    end
  end

  // Compare the next pulse with the lead in the strobe cycle
  // Both borrow cases of the upper half are formed at once, so the sign of the 64-bit
  // difference is ready in the next cycle with the equality.
  assign lead_lo_borrow                       = pps_next_lo_q < lead_lo_q;
  assign lead_hi_diff                         = pps_next_hi_q - lead_hi_q;
  assign lead_hi_diff_borrow                  = pps_next_hi_q - lead_hi_q - half_t'(1);
  assign {pps_next_lo_carry, pps_next_lo_sum} = {1'b0, pps_next_lo_q} + {1'b0, pps_period_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_lo_eq_q       <= 1'b0;
      pps_hi_eq_q       <= 1'b0;
      pps_borrow_q      <= 1'b0;
      pps_sign_q        <= 1'b0;
      pps_sign_borrow_q <= 1'b0;
      pps_start_q       <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        pps_lo_eq_q       <= lead_lo_q == pps_next_lo_q;
        pps_hi_eq_q       <= lead_hi_q == pps_next_hi_q;
        pps_borrow_q      <= lead_lo_borrow;
        pps_sign_q        <= lead_hi_diff[HalfWidth-1];
        pps_sign_borrow_q <= lead_hi_diff_borrow[HalfWidth-1];
      end
      pps_start_q <= pps_hit;
    end
  end

  // Start or skip the pulse
  assign pps_hit  = s1_valid_i & pps_enable_q & pps_lo_eq_q & pps_hi_eq_q;
  assign pps_skip = s1_valid_i & pps_enable_q & (pps_borrow_q ? pps_sign_borrow_q : pps_sign_q);

  // Delay each start by its own phase
  // Starts can overlap by more than a sample, so each one sets its own slot in the pending
  // vector instead of sharing a counter.
  always_comb begin
    rise_due = rise_pending_q;
    if (pps_start_q) begin
      rise_due[PpsExtra+int'(pps_phase_q)] = 1'b1;
    end
  end

  assign pps_rise = rise_due[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_pending_q <= '0;
      pps_q          <= 1'b0;
      width_left_q   <= '0;
    end else begin
      rise_pending_q <= rise_due >> 1;

      // Hold the output for the width
      if (pps_rise) begin
        pps_q        <= 1'b1;
        width_left_q <= pps_width_q;
      end else if (pps_q) begin
        if (width_left_q <= half_t'(1)) begin
          pps_q <= 1'b0;
        end else begin
          width_left_q <= width_left_q - 1'b1;
        end
      end
    end
  end

  // Count the cycles since the last strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= CycleMax;
    end else if (s1_valid_i) begin
      cycle_q <= '0;
    end else if (cycle_q != CycleMax) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Check the strobes behind each pulse
  // A pulse stays in flight for PpsLead strobes. Any strobe that follows its predecessor later
  // than the interval marks every pulse in flight, and the pulse is judged as its own sample's
  // strobe leaves.
  assign flight_bad  = flight_bad_q | (flight_q & {PpsLead{gap_q}});
  assign pps_invalid = s2_valid_i & flight_q[PpsLead-1] & flight_bad[PpsLead-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q        <= 1'b0;
      flight_q     <= '0;
      flight_bad_q <= '0;
    end else begin
      if (s1_valid_i) begin
        gap_q <= cycle_q != CycleWidth'(Interval - 1);
      end
      if (s2_valid_i) begin
        flight_q     <= {flight_q[PpsLead-2:0], pps_start_q};
        flight_bad_q <= {flight_bad[PpsLead-2:0], 1'b0};
      end
    end
  end

  // Stamp each mark after the port latency
  assign rise = event_i & ~event_prev_q & event_enable_q;

  for (genvar k = 0; k < NumEvents; k++) begin : gen_mark_line
    assign mark_due[k] = mark_line_q[k][MarkDelay-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_prev_q <= '0;
      mark_line_q  <= '0;
      count_q      <= '0;
      stamp_q      <= '0;
      mark_valid_q <= '0;
    end else begin
      event_prev_q <= event_i;
      mark_valid_q <= mark_due;
      for (int k = 0; k < NumEvents; k++) begin
        mark_line_q[k] <= {mark_line_q[k][MarkDelay-2:0], rise[k]};
        if (mark_due[k]) begin
          count_q[k]        <= count_q[k] + 1'b1;
          stamp_q[k].sample <= strobe_index_i;
          stamp_q[k].cycle  <= cycle_q;
          stamp_q[k].valid  <= cycle_q < CycleWidth'(Interval);
          stamp_q[k].count  <= count_q[k] + 1'b1;
        end
      end
    end
  end

  // Read the registers
  always_comb begin
    known_o     = 1'b1;
    read_data_o = '0;
    unique case (offset_i)
      OffsetPpsCtrl:      read_data_o = DataWidth'({pps_phase_q, 3'b0, pps_enable_q});
      OffsetPpsNextLo:    read_data_o = pps_next_lo_q;
      OffsetPpsNextHi:    read_data_o = pps_next_hi_q;
      OffsetPpsPeriod:    read_data_o = pps_period_q;
      OffsetPpsWidth:     read_data_o = pps_width_q;
      OffsetEventCtrl:    read_data_o = DataWidth'(event_enable_q);
      OffsetEvent0Lo:     read_data_o = stamp_q[0].sample[HalfWidth-1:0];
      OffsetEvent0Hi:     read_data_o = capture_hi_q[0];
      OffsetEvent0Info:   read_data_o = capture_info_q[0];
      OffsetEvent1Lo:     read_data_o = stamp_q[1].sample[HalfWidth-1:0];
      OffsetEvent1Hi:     read_data_o = capture_hi_q[1];
      OffsetEvent1Info:   read_data_o = capture_info_q[1];
      OffsetPpsStatus:    read_data_o = DataWidth'({skipped_q, invalid_q});
      OffsetPpsInvalidLo: read_data_o = invalid_lo_q;
      OffsetPpsInvalidHi: read_data_o = invalid_capture_q;
      default:            known_o = 1'b0;
    endcase
  end

  // Capture the rest of a stamp with its low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_hi_q      <= '0;
      capture_info_q    <= '0;
      invalid_capture_q <= '0;
    end else if (accept_i && !write_i) begin
      for (int k = 0; k < NumEvents; k++) begin
        if (offset_i == OffsetEventLo[k]) begin
          capture_hi_q[k]   <= stamp_q[k].sample[SampleWidth-1:HalfWidth];
          capture_info_q[k] <= {stamp_q[k].count, 11'b0, stamp_q[k].valid, stamp_q[k].cycle};
        end
      end
      if (offset_i == OffsetPpsInvalidLo) begin
        invalid_capture_q <= invalid_hi_q;
      end
    end
  end

  // Keep the sticky PPS flags
  // Flags are set only on strobe cycles, which never take a register write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_q    <= 1'b0;
      skipped_q    <= 1'b0;
      invalid_lo_q <= '0;
      invalid_hi_q <= '0;
    end else begin
      if (pps_invalid) begin
        invalid_q    <= 1'b1;
        invalid_lo_q <= strobe_index_i[HalfWidth-1:0];
        invalid_hi_q <= strobe_index_i[SampleWidth-1:HalfWidth];
      end
      if (pps_skip) begin
        skipped_q <= 1'b1;
      end
      if (accept_i && write_i && offset_i == OffsetPpsStatus) begin
        if (wdata_i[0]) begin
          invalid_q <= 1'b0;
        end
        if (wdata_i[1]) begin
          skipped_q <= 1'b0;
        end
      end
    end
  end

  // Write the registers and advance the schedule
  // Writes are accepted only between strobes, so they never meet a hit or its carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_enable_q   <= 1'b0;
      pps_phase_q    <= '0;
      pps_next_lo_q  <= '0;
      pps_next_hi_q  <= '0;
      pps_carry_q    <= 1'b0;
      pps_period_q   <= '0;
      pps_width_q    <= '0;
      event_enable_q <= '0;
    end else begin
      if (pps_hit || pps_skip) begin
        pps_next_lo_q <= pps_next_lo_sum;
        pps_carry_q   <= pps_next_lo_carry;
        if (pps_period_q == '0) begin
          pps_enable_q <= 1'b0;
        end
      end else if (s2_valid_i) begin
        pps_carry_q <= 1'b0;
      end

      if (s2_valid_i && pps_carry_q) begin
        pps_next_hi_q <= pps_next_hi_q + 1'b1;
      end

      if (accept_i && write_i) begin
        unique case (offset_i)
          OffsetPpsCtrl: begin
            pps_enable_q <= wdata_i[0];
            pps_phase_q  <= wdata_i[7:4];
          end
          OffsetPpsNextLo: pps_next_lo_q <= wdata_i;
          OffsetPpsNextHi: pps_next_hi_q <= wdata_i;
          OffsetPpsPeriod: pps_period_q <= wdata_i;
          OffsetPpsWidth:  pps_width_q <= wdata_i;
          OffsetEventCtrl: event_enable_q <= wdata_i[NumEvents-1:0];
          default:         ;
        endcase
      end
    end
  end

  assign pps_o        = pps_q;
  assign mark_valid_o = mark_valid_q;
  assign mark_o       = stamp_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  initial begin
    assert (PpsLead >= 2 && PpsExtra >= 0 && PpsExtra < Interval && MarkDelay >= 2)
    else $fatal(1, "cg_timebase_marks needs a port latency of at least one interval");
  end

  // Keep host writes clear of the PPS schedule
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_i && write_i |-> !sample_valid_i && !s1_valid_i && !s2_valid_i)
  else $error("PPS register write met a strobe");

  // Keep the lead counter PpsLead samples ahead between strobes
  assert property (@(posedge clk) disable iff (!rst_n)
                   !sample_valid_i && !s1_valid_i |->
                   {lead_hi_q, lead_lo_q} == count_i + SampleWidth'(PpsLead))
  else $error("PPS lead counter out of step with the sample counter");

  // Start or skip a pulse, never both
  assert property (@(posedge clk) disable iff (!rst_n) !(pps_hit && pps_skip))
  else $error("PPS pulse both started and skipped");

  // Raise the output PpsExtra plus the phase after each start
  for (genvar phase = 0; phase < (1 << CycleWidth); phase++) begin : gen_rise_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     pps_start_q && pps_phase_q == CycleWidth'(phase) |->
                     ##(PpsExtra + phase) pps_rise)
    else $error("PPS rose off its delay");
  end

  // Hold the pulse high for its width
  assert property (@(posedge clk) disable iff (!rst_n) pps_rise |=> pps_q)
  else $error("PPS start lost");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(pps_q) |-> $past(pps_rise))
  else $error("PPS rose without a scheduled pulse");

  // Flag a pulse invalid only behind a strobe gap
  assert property (@(posedge clk) disable iff (!rst_n) pps_invalid |-> |flight_bad_q || gap_q)
  else $error("PPS pulse flagged without a gap");

  // Publish each mark once, exactly the port latency after its edge
  for (genvar k = 0; k < NumEvents; k++) begin : gen_mark_check
    assert property (@(posedge clk) disable iff (!rst_n) rise[k] |-> ##(MarkDelay + 1) mark_valid_q[k])
    else $error("mark %0d published off the port latency", k);

    assert property (@(posedge clk) disable iff (!rst_n)
                     mark_valid_q[k] |-> stamp_q[k].count == count_q[k])
    else $error("mark %0d stamped with a stale count", k);

    assert property (@(posedge clk) disable iff (!rst_n)
                     mark_valid_q[k] && stamp_q[k].valid |-> stamp_q[k].cycle < CycleWidth'(Interval))
    else $error("mark %0d valid beyond the pacer interval", k);

    assert property (@(posedge clk) disable iff (!rst_n) mark_valid_q[k] |=> !mark_valid_q[k])
    else $error("mark %0d reported twice", k);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
