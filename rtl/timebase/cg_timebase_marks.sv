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
  localparam logic [NumEvents-1:0][OffsetWidth-1:0] OffsetEventLo = {
    OffsetEvent1Lo, OffsetEvent0Lo
  };

  typedef logic [HalfWidth-1:0] half_t;

  typedef struct packed {
    logic [SampleWidth-1:0] sample;
    logic [CycleWidth-1:0] cycle;
  } time_t;

  // PPS schedule and pulse
  logic pps_enable_q;
  logic [CycleWidth-1:0] pps_phase_q;
  half_t pps_next_lo_q;
  half_t pps_next_hi_q;
  logic pps_carry_q;
  half_t pps_period_q;
  half_t pps_width_q;
  logic pps_lo_eq_q;
  logic pps_hi_eq_q;
  logic pps_hit;
  logic pps_start_q;
  logic delay_run_q;
  logic [CycleWidth-1:0] delay_q;
  logic pps_rise;
  logic pps_q;
  half_t width_left_q;
  half_t pps_next_lo_sum;
  logic pps_next_lo_carry;

  // Event marks
  logic [CycleWidth-1:0] cycle_q;
  time_t time_d1_q;
  time_t time_d2_q;
  logic [NumEvents-1:0] event_enable_q;
  logic [NumEvents-1:0] event_prev_q;
  logic [NumEvents-1:0] rise;
  logic [NumEvents-1:0][CountWidth-1:0] count_q;
  cg_pkg::cg_mark_t [NumEvents-1:0] stamp_q;
  logic [NumEvents-1:0] mark_valid_q;
  half_t [NumEvents-1:0] capture_hi_q;
  logic [NumEvents-1:0][DataWidth-1:0] capture_info_q;

  // Compare with the next pulse in the strobe cycle
  assign pps_hit = s1_valid_i & pps_enable_q & pps_lo_eq_q & pps_hi_eq_q;
  assign {pps_next_lo_carry, pps_next_lo_sum} = {1'b0, pps_next_lo_q} + {1'b0, pps_period_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_lo_eq_q <= 1'b0;
      pps_hi_eq_q <= 1'b0;
      pps_start_q <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        pps_lo_eq_q <= count_i[HalfWidth-1:0] == pps_next_lo_q;
        pps_hi_eq_q <= count_i[SampleWidth-1:HalfWidth] == pps_next_hi_q;
      end
      pps_start_q <= pps_hit;
    end
  end

  // Delay the rising edge by the phase
  // pps_start_q is high in the cycle the strobe leaves, so a phase of 0 raises the output on
  // the next edge.
  assign pps_rise = pps_start_q ? (pps_phase_q == '0) : (delay_run_q && delay_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_run_q  <= 1'b0;
      delay_q      <= '0;
      pps_q        <= 1'b0;
      width_left_q <= '0;
    end else begin
      if (pps_start_q) begin
        delay_run_q <= pps_phase_q != '0;
        delay_q     <= pps_phase_q - 1'b1;
      end else if (delay_run_q) begin
        delay_run_q <= delay_q != '0;
        delay_q     <= delay_q - 1'b1;
      end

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
  // The stamp is taken from two cycles back, which removes the synchronizer delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= CycleMax;
      time_d1_q <= '{sample : '0, cycle: CycleMax};
      time_d2_q <= '{sample : '0, cycle: CycleMax};
    end else begin
      if (s1_valid_i) begin
        cycle_q <= '0;
      end else if (cycle_q != CycleMax) begin
        cycle_q <= cycle_q + 1'b1;
      end
      time_d1_q <= '{sample : strobe_index_i, cycle: cycle_q};
      time_d2_q <= time_d1_q;
    end
  end

  // Stamp the rising edges
  assign rise = event_i & ~event_prev_q & event_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_prev_q <= '0;
      count_q      <= '0;
      stamp_q      <= '0;
      mark_valid_q <= '0;
    end else begin
      event_prev_q <= event_i;
      mark_valid_q <= rise;
      for (int k = 0; k < NumEvents; k++) begin
        if (rise[k]) begin
          count_q[k]        <= count_q[k] + 1'b1;
          stamp_q[k].sample <= time_d2_q.sample;
          stamp_q[k].cycle  <= time_d2_q.cycle;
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
      OffsetPpsCtrl:    read_data_o = DataWidth'({pps_phase_q, 3'b0, pps_enable_q});
      OffsetPpsNextLo:  read_data_o = pps_next_lo_q;
      OffsetPpsNextHi:  read_data_o = pps_next_hi_q;
      OffsetPpsPeriod:  read_data_o = pps_period_q;
      OffsetPpsWidth:   read_data_o = pps_width_q;
      OffsetEventCtrl:  read_data_o = DataWidth'(event_enable_q);
      OffsetEvent0Lo:   read_data_o = stamp_q[0].sample[HalfWidth-1:0];
      OffsetEvent0Hi:   read_data_o = capture_hi_q[0];
      OffsetEvent0Info: read_data_o = capture_info_q[0];
      OffsetEvent1Lo:   read_data_o = stamp_q[1].sample[HalfWidth-1:0];
      OffsetEvent1Hi:   read_data_o = capture_hi_q[1];
      OffsetEvent1Info: read_data_o = capture_info_q[1];
      default:          known_o = 1'b0;
    endcase
  end

  // Capture the rest of a stamp with its low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_hi_q   <= '0;
      capture_info_q <= '0;
    end else begin
      for (int k = 0; k < NumEvents; k++) begin
        if (accept_i && !write_i && offset_i == OffsetEventLo[k]) begin
          capture_hi_q[k]   <= stamp_q[k].sample[SampleWidth-1:HalfWidth];
          capture_info_q[k] <= {stamp_q[k].count, 12'b0, stamp_q[k].cycle};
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
      if (pps_hit) begin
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

  // Keep host writes clear of the PPS schedule
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept_i && write_i |-> !sample_valid_i && !s1_valid_i && !s2_valid_i)
  else $error("PPS register write met a strobe");

  // Hold the pulse high for its width
  assert property (@(posedge clk) disable iff (!rst_n) pps_rise |=> pps_q)
  else $error("PPS start lost");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps_q
  ) |-> $past(
      pps_start_q
  ) || $past(
      delay_run_q
  ))
  else $error("PPS rose without a scheduled pulse");

  // Stamp each mark once, with a count that steps by one
  for (genvar k = 0; k < NumEvents; k++) begin : gen_mark_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     mark_valid_q[k] |-> stamp_q[k].count == count_q[k])
    else $error("mark %0d stamped with a stale count", k);

    assert property (@(posedge clk) disable iff (!rst_n) mark_valid_q[k] |=> !mark_valid_q[k])
    else $error("mark %0d reported twice", k);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
