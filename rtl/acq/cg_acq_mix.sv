// Acquisition window mixer

module cg_acq_mix #(
    localparam int unsigned WindowWidth   = cg_acq_pkg::WindowWidth,
    localparam int unsigned RowWidth      = cg_acq_pkg::SnapRowWidth,
    localparam int unsigned WordWidth     = cg_acq_pkg::SnapWordWidth,
    localparam int unsigned SampleWidth   = cg_acq_pkg::FftInWidth,
    localparam int unsigned ExponentWidth = cg_acq_pkg::ExponentWidth
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start_i,
    input  logic [  WindowWidth-1:0] window_i,
    input  logic [             31:0] frequency_i,
    input  logic                     energy_only_i,
    output logic                     busy_o,
    output logic                     read_o,
    output logic [     RowWidth-1:0] read_row_o,
    input  logic [    WordWidth-1:0] read_data_i,
    output logic                     valid_o,
    input  logic                     ready_i,
    output logic [  SampleWidth-1:0] re_o,
    output logic [  SampleWidth-1:0] im_o,
    output logic                     last_o,
    output logic                     exponent_valid_o,
    output logic [ExponentWidth-1:0] exponent_o
);

  import cg_acq_twiddle_pkg::RotorWidth;
  import cg_acq_twiddle_pkg::RotorEntries;
  import cg_acq_twiddle_pkg::RotorSin;

  localparam int unsigned Points = cg_acq_pkg::FftPoints;
  localparam int unsigned PositionWidth = cg_acq_pkg::FftLog;
  localparam int unsigned SamplesPerMs = cg_acq_pkg::SamplesPerMs;
  localparam int unsigned Bits = cg_acq_pkg::SnapSampleBits;
  localparam int unsigned Rows = Points / 4;
  localparam int unsigned StartWidth = cg_acq_pkg::SnapIndexWidth;
  localparam int unsigned EnergyWidth = 20;
  localparam int unsigned Quarter = RotorEntries - 1;

  typedef struct packed {
    logic signed [Bits-1:0] q;
    logic signed [Bits-1:0] i;
  } lane_t;

  // Window start and frequency
  logic                                           active_q;
  logic        [   StartWidth-1:0]                start_q;
  logic        [             31:0]                frequency_q;
  logic                                           phase_load_q;
  logic                                           phase_wait_q;
  logic        [             31:0]                phase_q;
  logic        [             31:0]                phase_high_q;
  logic        [             31:0]                phase_low_q;

  // Row fetch
  logic        [PositionWidth-1:0]                fetch_row_q;
  logic                                           fetching_q;
  logic                                           inflight_q;
  logic        [              1:0]                fill_q;
  logic        [              1:0][WordWidth-1:0] rows_q;
  logic                                           issue;
  logic                                           push;
  logic                                           pop;

  // Sample pipeline
  logic                                           advance;
  logic                                           take;
  logic                                           energy_only_q;
  logic                                           take_row;
  logic                                           count;
  logic                                           last;
  logic        [  EnergyWidth-1:0]                step_energy;
  logic        [PositionWidth-1:0]                position_q;
  logic                                           lane_valid_q;
  logic                                           lane_last_q;
  lane_t                                          lane_q;
  logic        [              9:0]                angle_q;
  logic                                           rotor_valid_q;
  logic                                           rotor_last_q;
  lane_t                                          rotor_lane_q;
  logic signed [   RotorWidth-1:0]                cosine_q;
  logic signed [   RotorWidth-1:0]                sine_q;
  logic        [  EnergyWidth-1:0]                energy_q;
  lane_t                                          current;

  // Accept a window, and find its first phase j0 F from two halves of j0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      start_q       <= '0;
      frequency_q   <= '0;
      phase_load_q  <= 1'b0;
      phase_wait_q  <= 1'b0;
      energy_only_q <= 1'b0;
    end else begin
      phase_wait_q <= start_i;
      phase_load_q <= phase_wait_q;
      if (start_i) begin
        active_q      <= 1'b1;
        energy_only_q <= energy_only_i;
        start_q       <= StartWidth'(window_i * SamplesPerMs);
        frequency_q   <= frequency_i;
      end else if (count && last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    phase_high_q <= 32'(start_q[StartWidth-1:8] * frequency_q) << 8;
    phase_low_q  <= 32'(start_q[7:0] * frequency_q);
  end

  // Fetch the rows ahead of the samples
  // A read may be issued into the room that the row taken this cycle frees,
  // so the energy pass reads a row every cycle.
  assign issue = active_q && fetching_q && fill_q + 2'(inflight_q) - 2'(pop) < 2'd2 && !start_i;
  assign read_o = issue;
  assign read_row_o = RowWidth'(start_q >> 2) + RowWidth'(fetch_row_q);
  assign push = inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_row_q <= '0;
      fetching_q  <= 1'b0;
      inflight_q  <= 1'b0;
      fill_q      <= '0;
    end else if (start_i) begin
      fetch_row_q <= '0;
      fetching_q  <= 1'b1;
      inflight_q  <= 1'b0;
      fill_q      <= '0;
    end else begin
      inflight_q <= issue;
      if (issue) begin
        fetch_row_q <= fetch_row_q + 1'b1;
        if (fetch_row_q == PositionWidth'(Rows - 1)) begin
          fetching_q <= 1'b0;
        end
      end
      fill_q <= fill_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      rows_q[0] <= rows_q[1];
    end
    if (push) begin
      rows_q[fill_q-2'(pop)] <= read_data_i;
    end
  end

  // Take one sample per step from the head row
  // The pipeline holds whole while the FFT does not take the output. A pass
  // for the energy alone takes a whole row per cycle and sends nothing.
  assign advance = !valid_o || ready_i;
  assign take = !energy_only_q && advance && active_q && !phase_wait_q && !phase_load_q &&
      fill_q != '0;
  assign take_row = energy_only_q && active_q && fill_q != '0;
  assign pop = take_row || (take && position_q[1:0] == 2'd3);
  assign current = rows_q[0][position_q[1:0]*2*Bits+:2*Bits];
  assign count = take || take_row;
  assign last = position_q == PositionWidth'(Points - (energy_only_q ? 4 : 1));

  always_comb begin
    step_energy = '0;
    for (int lane = 0; lane < 4; lane++) begin
      lane_t sample;
      sample = rows_q[0][lane*2*Bits+:2*Bits];
      if (energy_only_q || PositionWidth'(lane) == PositionWidth'(position_q[1:0])) begin
        step_energy = step_energy + EnergyWidth'(sample.i * sample.i) +
            EnergyWidth'(sample.q * sample.q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q   <= '0;
      lane_valid_q <= 1'b0;
      lane_last_q  <= 1'b0;
      energy_q     <= '0;
    end else if (start_i) begin
      position_q   <= '0;
      lane_valid_q <= 1'b0;
      energy_q     <= '0;
    end else begin
      if (advance) begin
        lane_valid_q <= take;
        lane_last_q  <= take && last;
      end
      if (count) begin
        position_q <= position_q + (take_row ? PositionWidth'(4) : PositionWidth'(1));
        energy_q   <= energy_q + step_energy;
      end
    end
  end

  // Advance the phase by F per sample from j0 F
  always_ff @(posedge clk) begin
    if (phase_load_q) begin
      phase_q <= phase_high_q + phase_low_q;
    end else if (take) begin
      phase_q <= phase_q + frequency_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && take) begin
      lane_q  <= current;
      angle_q <= phase_q[31:22];
    end
  end

  // Look up the rotor, folding the quarter wave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotor_valid_q <= 1'b0;
      rotor_last_q  <= 1'b0;
    end else if (start_i) begin
      rotor_valid_q <= 1'b0;
    end else if (advance) begin
      rotor_valid_q <= lane_valid_q;
      rotor_last_q  <= lane_last_q;
    end
  end

  // Keep the last rotor entry out of the table
  // A 257-entry table is widened to 512 rows, which is above the flow's 4,096-bit limit for
  // an inferred memory, so the table holds entries 0 to 255 and entry 256 is a constant.
  typedef logic [RotorWidth-1:0] rotor_table_t[Quarter];

  function automatic rotor_table_t rotor_table();
    rotor_table_t values;
    for (int i = 0; i < Quarter; i++) begin
      values[i] = RotorSin[i];
    end
    return values;
  endfunction

  localparam rotor_table_t RotorTable = rotor_table();
  localparam logic [RotorWidth-1:0] RotorTop = RotorSin[Quarter];

  logic [7:0] rotor_entry;
  logic signed [RotorWidth-1:0] rotor_low;
  logic signed [RotorWidth-1:0] rotor_high;

  assign rotor_entry = angle_q[7:0];
  assign rotor_low   = $signed(RotorTable[rotor_entry]);
  assign rotor_high  = rotor_entry == '0 ? $signed(RotorTop) : $signed(RotorTable[-rotor_entry]);

  always_ff @(posedge clk) begin
    if (advance) begin
      rotor_lane_q <= lane_q;
      unique case (angle_q[9:8])
        2'd0: begin
          cosine_q <= rotor_high;
          sine_q   <= rotor_low;
        end
        2'd1: begin
          cosine_q <= -rotor_low;
          sine_q   <= rotor_high;
        end
        2'd2: begin
          cosine_q <= -rotor_high;
          sine_q   <= -rotor_low;
        end
        default: begin
          cosine_q <= rotor_low;
          sine_q   <= -rotor_high;
        end
      endcase
    end
  end

  // Mix, exact in 16 bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
      last_o  <= 1'b0;
    end else if (start_i) begin
      valid_o <= 1'b0;
    end else if (advance) begin
      valid_o <= rotor_valid_q;
      last_o  <= rotor_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      re_o <= SampleWidth'(rotor_lane_q.i * cosine_q + rotor_lane_q.q * sine_q);
      im_o <= SampleWidth'(rotor_lane_q.q * cosine_q - rotor_lane_q.i * sine_q);
    end
  end

  // Give the exponent from the window energy after the last sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_valid_o <= 1'b0;
      exponent_o       <= '0;
    end else begin
      exponent_valid_o <= count && last;
      if (count && last) begin
        exponent_o <= exponent_of(energy_q + step_energy);
      end
    end
  end

  function automatic logic [ExponentWidth-1:0] exponent_of(logic [EnergyWidth-1:0] energy);
    int length;
    length = 0;
    for (int b = 0; b < EnergyWidth; b++) begin
      if (energy[b]) length = b + 1;
    end
    return ExponentWidth'((length + 2) >> 1);
  endfunction

  assign busy_o = active_q || valid_o || lane_valid_q || rotor_valid_q;

endmodule
