// Pulse blanker

module cg_fe_blank (
    input  logic                            clk,
    input  logic                            rst_n,
    input  cg_pkg::cg_fe_word_t             word_i,
    input  cg_pkg::cg_fe_blank_cfg_t        cfg_i,
    input  logic                            count_clear_i,
    output cg_pkg::cg_fe_word_t             word_o,
    output logic                     [31:0] count_o,
    output logic                     [11:0] threshold_o,
    output logic                     [24:0] window_count_o,
    output logic                            rate_evt_o
);

  localparam int WordBits = cg_pkg::FeWordBits;
  localparam int MagBits = WordBits;
  localparam int WindowBits = 25;
  localparam int SumBits = WindowBits + MagBits;
  localparam int ThresholdBits = 12;
  localparam int MinWindow = 8;
  localparam int MaxWindow = 24;
  localparam int FactorBits = 8;
  localparam int MaxMagnitude = 2048;
  localparam int QuotientBits = 12;
  localparam int DivideSteps = QuotientBits / 2;
  localparam int StepBits = $clog2(DivideSteps + 1);
  localparam int ScaledBits = QuotientBits + FactorBits;

  typedef logic [MagBits-1:0] mag_t;
  typedef logic [WindowBits-1:0] window_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [ThresholdBits-1:0] threshold_t;
  typedef logic [QuotientBits-1:0] quotient_t;
  typedef logic [StepBits-1:0] step_t;
  typedef logic [ScaledBits-1:0] scaled_t;

  cg_pkg::cg_fe_blank_cfg_t                cfg_q;
  logic                                    in_commit_q;
  logic signed              [WordBits-1:0] in_i_q;
  logic signed              [WordBits-1:0] in_q_q;
  cg_pkg::cg_fe_word_t                     word_q;
  mag_t                                    mag_q;
  logic                                    measured_q;
  logic                     [         7:0] hold_q;
  logic                     [        31:0] count_q;
  window_t                                 seen_q;
  window_t                                 blanked_q;
  window_t                                 nonzero_q;
  sum_t                                    sum_q;
  window_t                                 window_count_q;
  logic                                    rate_evt_q;
  sum_t                                    remainder_q;
  sum_t                                    divisor_q;
  quotient_t                               quotient_q;
  step_t                                   steps_q;
  logic                                    quotient_valid_q;
  logic                                    raise_q;
  threshold_t                              last_threshold_q;
  scaled_t                                 scaled_q;
  logic                                    scaled_valid_q;
  threshold_t                              auto_q;
  logic                                    auto_valid_q;
  logic                     [         4:0] window;
  window_t                                 last_index;
  threshold_t                              threshold;
  logic                                    hit;
  logic                                    blank;
  logic                                    closing;
  window_t                                 blanked_next;
  window_t                                 nonzero_next;
  logic                                    nonzero;
  window_t                                 passed;
  sum_t                                    sum_next;
  logic                     [   SumBits:0] first_difference;
  logic                     [   SumBits:0] second_difference;
  logic                                    first_fits;
  logic                                    second_fits;
  sum_t                                    first_rest;
  sum_t                                    second_rest;

  function automatic mag_t magnitude(logic signed [WordBits-1:0] value);
    return value[WordBits-1] ? mag_t'(-value) : mag_t'(value);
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

  // Take the settings with a committed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '{
          enable: 1'b0,
          auto_threshold: 1'b0,
          threshold: 12'hFFF,
          hold: 8'd0,
          factor: 8'd16,
          rate_limit: 16'hFFFF,
          window: 5'd16
      };
    end else if (word_i.valid && word_i.commit) begin
      cfg_q <= cfg_i;
    end
  end

  // Measure the magnitude
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_commit_q <= 1'b0;
      in_i_q      <= '0;
      in_q_q      <= '0;
      mag_q       <= '0;
      measured_q  <= 1'b0;
    end else begin
      measured_q <= word_i.valid;
      if (word_i.valid) begin
        in_commit_q <= word_i.commit;
        in_i_q <= word_i.i;
        in_q_q <= word_i.q;
        mag_q <= (magnitude(
            word_i.i
        ) > magnitude(
            word_i.q
        )) ? magnitude(
            word_i.i
        ) : magnitude(
            word_i.q
        );
      end
    end
  end

  // Blank and hold
  assign threshold = (cfg_q.auto_threshold && auto_valid_q) ? auto_q : cfg_q.threshold;
  assign hit = mag_q > threshold;
  assign blank = cfg_q.enable & (hit | (hold_q != '0));
  assign nonzero = ~blank & (mag_q != '0);
  assign blanked_next = blanked_q + window_t'(blank);
  assign nonzero_next = nonzero_q + window_t'(nonzero);
  assign sum_next = sum_q + (blank ? '0 : sum_t'(mag_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q  <= '0;
      hold_q  <= '0;
      count_q <= '0;
    end else begin
      word_q.valid <= measured_q;
      if (measured_q) begin
        word_q.commit <= in_commit_q;
        word_q.i      <= blank ? '0 : in_i_q;
        word_q.q      <= blank ? '0 : in_q_q;
        if (!cfg_q.enable) begin
          hold_q <= '0;
        end else if (hit) begin
          hold_q <= cfg_q.hold;
        end else if (hold_q != '0) begin
          hold_q <= hold_q - 8'd1;
        end
      end
      if (count_clear_i) begin
        count_q <= '0;
      end else if (measured_q && blank && count_q != '1) begin
        count_q <= count_q + 32'd1;
      end
    end
  end

  // Close the window on its last sample
  // A committed sample opens a new window, so its statistics start from zero. Every window therefore
  // holds exactly 2^W samples, and the passed count is what the blanked count leaves. The mean is
  // taken over the passed samples above 0 only.
  assign closing = measured_q & ~in_commit_q & (seen_q == last_index);
  assign passed  = last_index - blanked_next + window_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q         <= '0;
      blanked_q      <= '0;
      nonzero_q      <= '0;
      sum_q          <= '0;
      window_count_q <= '0;
      rate_evt_q     <= 1'b0;
    end else begin
      rate_evt_q <= 1'b0;
      if (measured_q) begin
        if (in_commit_q) begin
          seen_q    <= window_t'(1);
          blanked_q <= window_t'(blank);
          nonzero_q <= window_t'(nonzero);
          sum_q     <= blank ? '0 : sum_t'(mag_q);
        end else if (seen_q == last_index) begin
          seen_q         <= '0;
          blanked_q      <= '0;
          nonzero_q      <= '0;
          sum_q          <= '0;
          window_count_q <= blanked_next;
          rate_evt_q     <= blanked_next > window_t'(cfg_q.rate_limit);
        end else begin
          seen_q    <= seen_q + window_t'(1);
          blanked_q <= blanked_next;
          nonzero_q <= nonzero_next;
          sum_q     <= sum_next;
        end
      end
    end
  end

  // Take two quotient bits per cycle
  assign first_difference = {1'b0, remainder_q} - {1'b0, divisor_q};
  assign first_fits = ~first_difference[SumBits];
  assign first_rest = first_fits ? first_difference[SumBits-1:0] : remainder_q;
  assign second_difference = {1'b0, first_rest} - {1'b0, divisor_q >> 1};
  assign second_fits = ~second_difference[SumBits];
  assign second_rest = second_fits ? second_difference[SumBits-1:0] : first_rest;

  // Divide the passed sum by the count above 0
  // The quotient is at most 2048, so the divisor starts 11 places up and the division ends after
  // six steps, with the product and the clamp before the next sample can reach the compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q      <= '0;
      divisor_q        <= '0;
      quotient_q       <= '0;
      steps_q          <= '0;
      quotient_valid_q <= 1'b0;
      raise_q          <= 1'b0;
      last_threshold_q <= '0;
    end else begin
      quotient_valid_q <= steps_q == step_t'(1);
      if (closing) begin
        remainder_q      <= sum_next;
        divisor_q        <= sum_t'(nonzero_next) << (QuotientBits - 1);
        quotient_q       <= '0;
        steps_q          <= step_t'(DivideSteps);
        raise_q          <= passed <= (last_index >> 1) || nonzero_next == '0;
        last_threshold_q <= threshold;
      end else if (steps_q != '0) begin
        remainder_q <= second_rest;
        divisor_q   <= divisor_q >> 2;
        quotient_q  <= {quotient_q[QuotientBits-3:0], first_fits, second_fits};
        steps_q     <= steps_q - step_t'(1);
      end
    end
  end

  // Scale the mean, or double the threshold
  // The threshold is doubled when the window blanked more than half of its samples or passed none
  // above 0. Both results go through the same shift and clamp, so the doubled value is put two
  // places up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_q       <= '0;
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= quotient_valid_q;
      if (quotient_valid_q) begin
        scaled_q <= raise_q ? scaled_t'({last_threshold_q, 1'b1, 2'b00}) :
            scaled_t'(quotient_q) * scaled_t'(cfg_q.factor);
      end
    end
  end

  // Clamp and take the new threshold
  // A commit restarts the threshold in the cycle that loads its settings, so the committed sample
  // is already compared with the fixed threshold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_q       <= '0;
      auto_valid_q <= 1'b0;
    end else if (word_i.valid && word_i.commit) begin
      auto_valid_q <= 1'b0;
    end else if (scaled_valid_q && cfg_q.auto_threshold) begin
      auto_q       <= (scaled_q >> 2) > scaled_t'(12'hFFF) ? 12'hFFF : threshold_t'(scaled_q >> 2);
      auto_valid_q <= 1'b1;
    end
  end

  assign word_o         = word_q;
  assign count_o        = count_q;
  assign threshold_o    = threshold;
  assign window_count_o = window_count_q;
  assign rate_evt_o     = rate_evt_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take a sample only between two samples
  assert property (@(posedge clk) disable iff (!rst_n) word_i.valid |-> !measured_q && steps_q == '0
                   && !quotient_valid_q && !scaled_valid_q)
  else $error("blanker sample while the previous one is in flight");

  // Close a window only with the divider idle
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> steps_q == '0
                   && !quotient_valid_q && !scaled_valid_q)
  else $error("blanker window closed while the divider is busy");

  // Check the quotient against the sum and the count
  sum_t    check_sum_q;
  window_t check_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_sum_q   <= '0;
      check_count_q <= '0;
    end else if (closing) begin
      check_sum_q   <= sum_next;
      check_count_q <= nonzero_next;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) quotient_valid_q && check_count_q != '0 |->
                   remainder_q < sum_t'(check_count_q) && sum_t'(quotient_q) * sum_t'(check_count_q)
                   + remainder_q == check_sum_q && quotient_q <= quotient_t'(MaxMagnitude))
  else $error("blanker mean does not divide the window sum");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
