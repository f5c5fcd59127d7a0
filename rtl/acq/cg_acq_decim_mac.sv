// Acquisition decimator control and products

module cg_acq_decim_mac #(
    parameter  int unsigned InWidth     = 12,
    localparam int unsigned IndexWidth  = cg_pkg::SampleWidth,
    localparam int unsigned ScaleWidth  = cg_acq_pkg::DecimScaleWidth,
    localparam int unsigned SampleBits  = cg_acq_pkg::SnapSampleBits,
    localparam int unsigned LengthWidth = cg_acq_pkg::SnapIndexWidth + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid_i,
    input  logic        [ IndexWidth-1:0] in_index_i,
    input  logic                          arm_i,
    input  logic        [ IndexWidth-1:0] start_i,
    input  logic        [LengthWidth-1:0] length_i,
    input  logic        [ ScaleWidth-1:0] scale_i,
    output logic                          load_o,
    output logic                          shift_o,
    input  logic signed [    InWidth-1:0] front_even_i_i,
    input  logic signed [    InWidth-1:0] front_even_q_i,
    input  logic signed [    InWidth-1:0] front_odd_i_i,
    input  logic signed [    InWidth-1:0] front_odd_q_i,
    input  logic signed [    InWidth-1:0] back_even_i_i,
    input  logic signed [    InWidth-1:0] back_even_q_i,
    input  logic signed [    InWidth-1:0] back_odd_i_i,
    input  logic signed [    InWidth-1:0] back_odd_q_i,
    input  logic signed [    InWidth-1:0] center_i_i,
    input  logic signed [    InWidth-1:0] center_q_i,
    output logic                          busy_o,
    output logic                          gap_o,
    output logic                          out_valid_o,
    output logic signed [ SampleBits-1:0] out_i_o,
    output logic signed [ SampleBits-1:0] out_q_o
);

  import cg_acq_pkg::DecimTaps;
  import cg_acq_pkg::DecimHalf;
  import cg_acq_pkg::DecimFactor;
  import cg_acq_pkg::DecimShift;
  import cg_acq_pkg::DecimLimit;
  import cg_acq_pkg::DecimCoefWidth;
  import cg_acq_pkg::DecimCoef;

  localparam int unsigned PairWidth = InWidth + 1;
  localparam int unsigned ProductWidth = PairWidth + DecimCoefWidth;
  localparam int unsigned AccWidth = InWidth + 17;
  localparam int unsigned ScaledWidth = AccWidth + ScaleWidth + 1;
  localparam int unsigned Steps = DecimHalf / 2 + 1;
  localparam int unsigned StepWidth = $clog2(Steps + 1);
  localparam int unsigned PhaseWidth = $clog2(DecimFactor);
  localparam int unsigned FinishDelay = 5;
  localparam int unsigned GapCycles = cg_pkg::CG_CFG.gap_cycles;
  localparam int unsigned IdleWidth = $clog2(GapCycles + 2);
  localparam int unsigned CleanWidth = $clog2(DecimTaps + 1);

  localparam int unsigned Bias = 2 ** (DecimShift - 1);

  logic                                     armed_q;
  logic                                     due;
  logic                                     load_q;
  logic        [            PhaseWidth-1:0] phase_q;
  logic        [           LengthWidth-1:0] left_q;
  logic        [            ScaleWidth-1:0] scale_q;
  logic                                     running_q;
  logic        [             StepWidth-1:0] step_q;
  logic                                     stepping_q;
  logic signed [        DecimCoefWidth-1:0] coef_even;
  logic signed [        DecimCoefWidth-1:0] coef_odd;
  logic signed [             PairWidth-1:0] sum_i        [        2];
  logic signed [             PairWidth-1:0] sum_q        [        2];
  logic signed [             PairWidth-1:0] pair_i_q     [        2];
  logic signed [             PairWidth-1:0] pair_q_q     [        2];
  logic signed [        DecimCoefWidth-1:0] coef_q       [        2];
  logic signed [          ProductWidth-1:0] product_i_q  [        2];
  logic signed [          ProductWidth-1:0] product_q_q  [        2];
  logic        [                       2:0] pipe_valid_q;
  logic        [                       1:0] pipe_first_q;
  logic        [           FinishDelay-1:0] finish_q;
  logic signed [              AccWidth-1:0] acc_i_q;
  logic signed [              AccWidth-1:0] acc_q_q;
  logic signed [           ScaledWidth-1:0] scaled_i_q;
  logic signed [           ScaledWidth-1:0] scaled_q_q;
  logic signed [ScaledWidth-DecimShift-1:0] rounded_i_q;
  logic signed [ScaledWidth-DecimShift-1:0] rounded_q_q;
  logic        [            IndexWidth-1:0] start_q;
  logic        [             IdleWidth-1:0] idle_q;
  logic                                     seen_q;
  logic                                     after_gap;
  logic        [            CleanWidth-1:0] clean_q;
  logic        [            CleanWidth-1:0] clean_next;
  logic                                     gap_q;

  function automatic logic signed [SampleBits-1:0] clamp(
      logic signed [ScaledWidth-DecimShift-1:0] value);
    if (value > (ScaledWidth - DecimShift)'(DecimLimit)) return SampleBits'(DecimLimit);
    if (value < -(ScaledWidth - DecimShift)'(DecimLimit)) return -SampleBits'(DecimLimit);
    return SampleBits'(value);
  endfunction

  // Count the core cycles between input samples
  // The count stops one past the gap limit, as the pacer's does, so a sample
  // follows a gap exactly when SAMPLE_GAP would be raised before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      seen_q <= 1'b0;
    end else if (in_valid_i) begin
      idle_q <= '0;
      seen_q <= 1'b1;
    end else if (seen_q && idle_q <= IdleWidth'(GapCycles)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  assign after_gap = seen_q && idle_q > IdleWidth'(GapCycles);

  // Count the history samples that arrived since the last gap
  // The count starts full, because the zeros before index 0 hold no gap.
  assign clean_next = after_gap ? CleanWidth'(1) :
      clean_q == CleanWidth'(DecimTaps) ? clean_q : clean_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q <= CleanWidth'(DecimTaps);
    end else if (in_valid_i) begin
      clean_q <= clean_next;
    end
  end

  // Pick every tenth sample from the start sample on
  assign due = armed_q && in_valid_i &&
      (running_q ? phase_q == PhaseWidth'(DecimFactor - 1) : in_index_i == start_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      running_q <= 1'b0;
      phase_q   <= '0;
      left_q    <= '0;
      scale_q   <= '0;
      start_q   <= '0;
      load_q    <= 1'b0;
      gap_q     <= 1'b0;
    end else begin
      load_q <= due;
      if (arm_i) begin
        gap_q     <= 1'b0;
        armed_q   <= length_i != '0;
        running_q <= 1'b0;
        left_q    <= length_i;
        scale_q   <= scale_i;
        start_q   <= start_i;
      end else if (in_valid_i && armed_q) begin
        if (due) begin
          // Flag a window that reaches back past the last gap
          gap_q     <= gap_q || clean_next != CleanWidth'(DecimTaps);
          running_q <= 1'b1;
          phase_q   <= '0;
          left_q    <= left_q - 1'b1;
          if (left_q == LengthWidth'(1)) begin
            armed_q <= 1'b0;
          end
        end else begin
          phase_q <= phase_q + 1'b1;
        end
      end
    end
  end

  // Step through the taps
  // Keep the step flag in a flop beside the count, set while the count is not
  // zero, because the tap halves take their shift enable from it and a decode
  // of the count would put logic on a path between the parts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q     <= '0;
      stepping_q <= 1'b0;
    end else if (load_q) begin
      step_q     <= StepWidth'(Steps);
      stepping_q <= 1'b1;
    end else if (stepping_q) begin
      step_q     <= step_q - 1'b1;
      stepping_q <= step_q != StepWidth'(1);
    end
  end

  assign load_o  = load_q;
  assign shift_o = stepping_q;

  // Select the coefficients of this step
  always_comb begin
    coef_even = '0;
    coef_odd  = '0;
    for (int c = 0; c < Steps - 1; c++) begin
      if (step_q == StepWidth'(Steps - c)) begin
        coef_even = DecimCoefWidth'(DecimCoef[2*c]);
        coef_odd  = DecimCoefWidth'(DecimCoef[2*c+1]);
      end
    end
    if (step_q == StepWidth'(1)) begin
      coef_even = DecimCoefWidth'(DecimCoef[DecimHalf]);
    end
  end

  // Add the taps that share a coefficient
  // The last step takes the centre tap alone.
  always_comb begin
    if (step_q == StepWidth'(1)) begin
      sum_i[0] = PairWidth'(center_i_i);
      sum_q[0] = PairWidth'(center_q_i);
      sum_i[1] = '0;
      sum_q[1] = '0;
    end else begin
      sum_i[0] = PairWidth'(front_even_i_i) + PairWidth'(back_even_i_i);
      sum_q[0] = PairWidth'(front_even_q_i) + PairWidth'(back_even_q_i);
      sum_i[1] = PairWidth'(front_odd_i_i) + PairWidth'(back_odd_i_i);
      sum_q[1] = PairWidth'(front_odd_q_i) + PairWidth'(back_odd_q_i);
    end
  end

  always_ff @(posedge clk) begin
    pair_i_q <= sum_i;
    pair_q_q <= sum_q;
    coef_q   <= '{coef_even, coef_odd};
  end

  // Multiply
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      product_i_q[k] <= ProductWidth'(pair_i_q[k] * coef_q[k]);
      product_q_q[k] <= ProductWidth'(pair_q_q[k] * coef_q[k]);
    end
  end

  // Track the steps down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_first_q <= '0;
      finish_q     <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], stepping_q};
      pipe_first_q <= {pipe_first_q[0], step_q == StepWidth'(Steps)};
      finish_q     <= {finish_q[FinishDelay-2:0], stepping_q && step_q == StepWidth'(1)};
    end
  end

  // Accumulate
  always_ff @(posedge clk) begin
    if (pipe_valid_q[1]) begin
      if (pipe_first_q[1]) begin
        acc_i_q <= AccWidth'(product_i_q[0]) + AccWidth'(product_i_q[1]);
        acc_q_q <= AccWidth'(product_q_q[0]) + AccWidth'(product_q_q[1]);
      end else begin
        acc_i_q <= acc_i_q + AccWidth'(product_i_q[0]) + AccWidth'(product_i_q[1]);
        acc_q_q <= acc_q_q + AccWidth'(product_q_q[0]) + AccWidth'(product_q_q[1]);
      end
    end
  end

  // Scale the sum
  always_ff @(posedge clk) begin
    if (finish_q[2]) begin
      scaled_i_q <= ScaledWidth'(acc_i_q * $signed({1'b0, scale_q}));
      scaled_q_q <= ScaledWidth'(acc_q_q * $signed({1'b0, scale_q}));
    end
  end

  // Round half up
  always_ff @(posedge clk) begin
    if (finish_q[3]) begin
      rounded_i_q <= (ScaledWidth - DecimShift)'((scaled_i_q + ScaledWidth'(Bias)) >>> DecimShift);
      rounded_q_q <= (ScaledWidth - DecimShift)'((scaled_q_q + ScaledWidth'(Bias)) >>> DecimShift);
    end
  end

  // Clamp to the 4-bit sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
      out_i_o     <= '0;
      out_q_o     <= '0;
    end else begin
      out_valid_o <= finish_q[4];
      if (finish_q[4]) begin
        out_i_o <= clamp(rounded_i_q);
        out_q_o <= clamp(rounded_q_q);
      end
    end
  end

  assign busy_o = armed_q || stepping_q || pipe_valid_q != '0 || finish_q != '0;
  assign gap_o  = gap_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Raise the gap flag only on a window of the capture
  assert property (@(posedge clk) disable iff (!rst_n) $rose(gap_o) |-> $past(due))
  else $error("cg_acq_decim_mac: gap flag raised outside a window");

  // Keep the step flag in line with the count
  assert property (@(posedge clk) disable iff (!rst_n) stepping_q == (step_q != '0))
  else $error("cg_acq_decim_mac: step flag out of line with the count");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
