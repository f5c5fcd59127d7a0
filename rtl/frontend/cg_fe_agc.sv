// AGC statistics and gain loop

module cg_fe_agc (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          scaled_valid_i,
    input  logic                                          scaled_commit_i,
    input  logic signed            [                19:0] scaled_i_i,
    input  logic signed            [                19:0] scaled_q_i,
    input  cg_pkg::cg_fe_agc_cfg_t                        cfg_i,
    input  logic                                          host_write_i,
    input  logic                   [cg_pkg::GainBits-1:0] host_gain_i,
    output logic                   [cg_pkg::GainBits-1:0] gain_o,
    output logic                                          gain_send_o,
    output logic                   [                24:0] high_count_o,
    output logic                   [                24:0] low_count_o,
    output logic                   [                31:0] windows_o
);

  localparam int GainBits = cg_pkg::GainBits;
  localparam int ScaledBits = 20;
  localparam int LevelShift = 8;
  localparam int LevelBits = ScaledBits - LevelShift;
  localparam int WindowBits = 25;
  localparam int MinWindow = 8;
  localparam int MaxWindow = 24;
  localparam logic [GainBits-1:0] GainReset = GainBits'(32);
  localparam logic [GainBits-1:0] GainMax = '1;

  typedef logic [LevelBits-1:0] level_t;
  typedef logic [WindowBits-1:0] window_t;

  cg_pkg::cg_fe_agc_cfg_t                cfg_q;
  logic                                  flags_valid_q;
  logic                                  flags_commit_q;
  logic                                  high_q;
  logic                                  low_q;
  window_t                               seen_q;
  window_t                               high_sum_q;
  window_t                               low_sum_q;
  window_t                               high_count_q;
  window_t                               low_count_q;
  logic                   [        31:0] windows_q;
  logic                                  step_q;
  logic                                  step_down_q;
  logic                                  step_up_q;
  logic                   [GainBits-1:0] gain_q;
  logic                                  send_q;
  logic                   [         4:0] window;
  window_t                               last_index;
  window_t                               high_next;
  window_t                               low_next;
  window_t                               high_limit;
  window_t                               low_limit;
  level_t                                level;

  function automatic level_t level_of(logic signed [ScaledBits-1:0] value);
    logic [ScaledBits-1:0] mag;
    mag = value[ScaledBits-1] ? ScaledBits'(-value) : ScaledBits'(value);
    return level_t'(mag >> LevelShift);
  endfunction

  // Clamp the window exponent
  always_comb begin
    window = cfg_q.window;
    if (window < 5'(MinWindow)) begin
      window = 5'(MinWindow);
    end else if (window > 5'(MaxWindow)) begin
      window = 5'(MaxWindow);
    end
  end

  assign last_index = window_t'((1 << window) - 1);
  assign high_limit = window_t'(cfg_q.target_high) << (window - 5'(MinWindow));
  assign low_limit  = window_t'(cfg_q.target_low) << (window - 5'(MinWindow));

  // Take the settings with a committed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '{
          enable: 1'b0,
          freeze: 1'b0,
          window: 5'd16,
          low: 8'd16,
          high: 8'd112,
          target_low: 8'd64,
          target_high: 8'd8
      };
    end else if (scaled_valid_i && scaled_commit_i) begin
      cfg_q <= cfg_i;
    end
  end

  // Classify the sample
  assign level = (level_of(
      scaled_i_i
  ) > level_of(
      scaled_q_i
  )) ? level_of(
      scaled_i_i
  ) : level_of(
      scaled_q_i
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q  <= 1'b0;
      flags_commit_q <= 1'b0;
      high_q         <= 1'b0;
      low_q          <= 1'b0;
    end else begin
      flags_valid_q <= scaled_valid_i;
      if (scaled_valid_i) begin
        flags_commit_q <= scaled_commit_i;
        high_q         <= level > level_t'(cfg_i.high);
        low_q          <= level < level_t'(cfg_i.low);
        if (!scaled_commit_i) begin
          high_q <= level > level_t'(cfg_q.high);
          low_q  <= level < level_t'(cfg_q.low);
        end
      end
    end
  end

  // Count over the window
  // A committed sample opens a new window, so its counts start from zero.
  assign high_next = high_sum_q + window_t'(high_q);
  assign low_next  = low_sum_q + window_t'(low_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= '0;
      high_sum_q   <= '0;
      low_sum_q    <= '0;
      high_count_q <= '0;
      low_count_q  <= '0;
      windows_q    <= '0;
      step_q       <= 1'b0;
      step_down_q  <= 1'b0;
      step_up_q    <= 1'b0;
    end else begin
      step_q <= 1'b0;
      if (flags_valid_q) begin
        if (flags_commit_q) begin
          seen_q     <= window_t'(1);
          high_sum_q <= window_t'(high_q);
          low_sum_q  <= window_t'(low_q);
        end else if (seen_q == last_index) begin
          seen_q       <= '0;
          high_sum_q   <= '0;
          low_sum_q    <= '0;
          high_count_q <= high_next;
          low_count_q  <= low_next;
          windows_q    <= windows_q + 32'd1;
          step_q       <= cfg_q.enable & ~cfg_q.freeze;
          step_down_q  <= high_next > high_limit;
          step_up_q    <= low_next > low_limit;
        end else begin
          seen_q     <= seen_q + window_t'(1);
          high_sum_q <= high_next;
          low_sum_q  <= low_next;
        end
      end
    end
  end

  // Step the gain word, a host write first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= GainReset;
      send_q <= 1'b0;
    end else begin
      send_q <= 1'b0;
      if (host_write_i) begin
        gain_q <= host_gain_i;
        send_q <= 1'b1;
      end else if (step_q && step_down_q && gain_q != '0) begin
        gain_q <= gain_q - GainBits'(1);
        send_q <= 1'b1;
      end else if (step_q && !step_down_q && step_up_q && gain_q != GainMax) begin
        gain_q <= gain_q + GainBits'(1);
        send_q <= 1'b1;
      end
    end
  end

  assign gain_o       = gain_q;
  assign gain_send_o  = send_q;
  assign high_count_o = high_count_q;
  assign low_count_o  = low_count_q;
  assign windows_o    = windows_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take a sample only between two samples
  assert property (@(posedge clk) disable iff (!rst_n) scaled_valid_i |-> !flags_valid_q && !step_q)
  else $error("AGC sample while the previous one is in flight");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
