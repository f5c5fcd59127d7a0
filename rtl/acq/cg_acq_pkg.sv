// Acquisition engine package

package cg_acq_pkg;

  // FFT sizes
  localparam int FftPoints = 8192;
  localparam int FftLog = 13;
  localparam int FftStages = 13;
  localparam int FftMaxWidth = 24;
  localparam int FftButterflyLatency = 1;
  localparam int FftTwiddleLatency = 7;

  // Stage widths, scaling and twiddles
  // Rails grow by one bit per stage through stage 8 and then stay at 24
  // bits, where every butterfly halves with rounding.
  localparam int FftStageWidth[FftStages+1] = '{
      16,
      17,
      18,
      19,
      20,
      21,
      22,
      23,
      24,
      24,
      24,
      24,
      24,
      24
  };
  localparam int FftStageShift[FftStages] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};
  localparam bit FftTwiddleAfter[FftStages] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0};
  localparam int FftTwiddleShift = 14;
  localparam int FftInWidth = FftStageWidth[0];
  localparam int FftOutWidth = FftStageWidth[FftStages];

  function automatic int fft_delay(int stage);
    return FftPoints >> (stage + 1);
  endfunction

  // Steps from the FFT input to the input of a stage
  function automatic int fft_stage_latency(int stage);
    int total = 0;
    for (int s = 0; s < stage; s++) begin
      total += fft_delay(s) + FftButterflyLatency;
      if (FftTwiddleAfter[s]) total += FftTwiddleLatency;
    end
    return total;
  endfunction

  localparam int FftLatency = fft_stage_latency(FftStages);

  // Saturate to a signed width
  function automatic logic signed [47:0] saturate(logic signed [47:0] value, int unsigned width);
    logic signed [47:0] high;
    logic signed [47:0] low;
    high = (48'sd1 <<< (width - 1)) - 48'sd1;
    low  = -(48'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Round half up after an arithmetic shift
  function automatic logic signed [47:0] fft_round(logic signed [47:0] value, int unsigned shift);
    logic signed [47:0] bias;
    bias = (shift == 0) ? 48'sd0 : (48'sd1 <<< (shift - 1));
    return (value + bias) >>> shift;
  endfunction

endpackage
