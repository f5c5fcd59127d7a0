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

  // Decimator
  localparam int DecimTaps = 201;
  localparam int DecimHalf = 100;
  localparam int DecimFactor = 10;
  localparam int DecimShift = 28;
  localparam int DecimLimit = 7;
  localparam int DecimCoefWidth = 14;
  localparam int DecimScaleWidth = 8;
  localparam int SnapSampleBits = 4;
  localparam int SnapIndexWidth = 17;
  localparam int SnapRowWidth = 15;
  localparam int SnapWordWidth = 32;

  // Filter coefficients h[0] to h[100], with h[200 - t] = h[t]
  localparam int DecimCoef[DecimHalf+1] = '{
      10,
      13,
      16,
      18,
      18,
      17,
      15,
      11,
      6,
      0,
      -6,
      -13,
      -19,
      -25,
      -29,
      -32,
      -32,
      -29,
      -24,
      -16,
      -5,
      7,
      21,
      34,
      47,
      57,
      63,
      65,
      62,
      53,
      38,
      19,
      -5,
      -31,
      -57,
      -82,
      -103,
      -117,
      -123,
      -120,
      -106,
      -82,
      -49,
      -7,
      39,
      86,
      131,
      171,
      199,
      215,
      214,
      196,
      159,
      106,
      40,
      -36,
      -117,
      -196,
      -266,
      -321,
      -355,
      -363,
      -343,
      -293,
      -214,
      -110,
      13,
      147,
      281,
      406,
      510,
      584,
      617,
      603,
      539,
      423,
      261,
      59,
      -171,
      -414,
      -652,
      -867,
      -1039,
      -1148,
      -1178,
      -1115,
      -948,
      -674,
      -293,
      187,
      752,
      1385,
      2061,
      2754,
      3435,
      4075,
      4644,
      5117,
      5471,
      5691,
      5766
  };

  // Search
  localparam int SamplesPerMs = 4092;
  localparam int WindowWidth = 5;
  localparam int ExponentWidth = 4;
  localparam int SpectrumWidth = 8;
  localparam int SpectrumLimit = 127;
  localparam int CorrLanes = 4;
  localparam int PartialWidth = 21;
  localparam int PowerShift = 12;
  localparam int NoiseWidth = 52;
  localparam int CfarWidth = 16;
  // 19.625 times the mean cell, a false detection in about 100 L1C searches
  localparam int CfarReset = 314;
  localparam int CellCountWidth = 22;

  // Candidate list
  localparam int CandEntries = 8;
  localparam int CandNearLags = 4;
  localparam int CandNearBins = 2;
  localparam int CellValueWidth = 32;
  localparam int CellPhaseWidth = 16;
  localparam int CellBinWidth = 7;

  typedef struct packed {
    logic [CellValueWidth-1:0] value;
    logic [CellPhaseWidth-1:0] phase;
    logic signed [CellBinWidth-1:0] bin;
  } cell_t;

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

  // Engine top
  localparam int SignalBanks = 21;
  localparam int CodeBanks = 10;
  localparam int BankRows = 4096;
  localparam int BankAddrWidth = 12;
  localparam int BankWidth = 5;
  localparam int CodeBankWidth = 4;
  localparam int FrameCountWidth = 8;
  localparam int CodeExponent = 10;
  localparam int WindowStep = 131202;
  localparam int MaxWindows = 29;
  localparam int Peaks = 3;

  typedef enum logic [1:0] {
    FrameCode,
    FrameWindow,
    FrameInverse
  } frame_kind_e;

  // One FFT frame, in the order the FFT takes them
  typedef struct packed {
    frame_kind_e kind;
    logic [WindowWidth-1:0] index;
    logic [BankWidth-1:0] bank;
    logic [31:0] frequency;
    logic [CellPhaseWidth-1:0] offset;
    logic signed [CellBinWidth-1:0] bin;
    logic first;
    logic last;
    logic final_frame;
  } frame_t;

  // One pass of the product sum over 8,192 bins
  typedef struct packed {
    logic [CorrLanes-1:0] lane_on;
    logic [CorrLanes-1:0][BankWidth-1:0] signal_bank;
    logic [CorrLanes-1:0][CodeBankWidth-1:0] code_bank;
    logic [CorrLanes-1:0][15:0] cosine;
    logic [CorrLanes-1:0][15:0] sine;
    logic [CorrLanes-1:0][ExponentWidth-1:0] shift;
    logic signed [4:0] shift_bins;
    logic partial_in;
    logic partial_out;
    logic to_fft;
    logic [FrameCountWidth-1:0] need;
  } pass_t;

  // Search settings taken at the start
  typedef struct packed {
    logic [5:0] channel;
    logic [3:0] period;
    logic [3:0] coherent;
    logic [4:0] blocks;
    logic [3:0] per_period;
    logic [4:0] span;
    logic [31:0] doppler;
    logic [CfarWidth-1:0] cfar;
    logic [cg_pkg::MaskLen-1:0] blank;
  } search_cfg_t;

  // Search result
  typedef struct packed {
    logic [Peaks-1:0] valid;
    logic [Peaks-1:0] detected;
    cell_t [Peaks-1:0] peak;
    logic [NoiseWidth-1:0] noise;
    logic [ExponentWidth-1:0] exponent;
  } result_t;

  // Acquisition record fields, bytes 4 to 63
  typedef struct packed {
    logic [5:0] channel;
    logic [3:0] period;
    logic [3:0] coherent;
    logic [4:0] blocks;
    logic [63:0] date;
    logic [31:0] doppler;
    logic [CfarWidth-1:0] cfar;
    logic gap;
    result_t result;
  } record_t;

endpackage
