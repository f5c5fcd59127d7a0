// Lock estimators

module cg_lock_est #(
    parameter type result_t = cg_pkg::cg_tlp_result_t,
    parameter type lock_t   = cg_pkg::cg_lock_result_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  result_t              result_i,
    input  logic                 result_valid_i,
    output logic                 result_ready_o,
    output lock_t                lock_o,
    output logic                 lock_valid_o,
    input  logic                 lock_ready_i,
    input  cg_pkg::cg_lock_cfg_t cfg_i
);

  import cg_pkg::*;
  import cg_lock_log_pkg::*;

  localparam int RailWidth = 16;
  localparam int ExponentWidth = 4;
  localparam int MaxExponent = 10;
  localparam int PromptWidth = RailWidth + MaxExponent;
  localparam int SquareWidth = 32;
  localparam int SumWidth = 34;
  localparam int MagWidth = SumWidth - 1;
  localparam int HalfLow = 17;
  localparam int HalfHigh = MagWidth - HalfLow;
  localparam int WbpWidth = 59;
  localparam int WbpSplit = 30;
  localparam int CountWidth = 8;
  localparam int ElapsedWidth = Cn0MsWidth + 1;
  localparam int PliWeightWidth = DumpMsWidth + 1;
  localparam int OffsetStepBits = 5;
  localparam int KwLowWidth = WbpSplit + CountWidth;
  localparam int KwHighWidth = WbpWidth - WbpSplit + CountWidth;
  localparam int PowerWidth = 67;
  localparam int PowerSplit = 34;
  localparam int PowerHigh = PowerWidth - PowerSplit;
  localparam int ZerosWidth = $clog2(PowerWidth);
  localparam int MantWidth = 32;
  localparam int QuotBits = 17;
  localparam int FracWidth = QuotBits - 1;
  localparam int IndexWidth = $clog2(LogEntries);
  localparam int ExpDiffWidth = 8;
  localparam int DbWidth = 20;
  localparam int DbFracBits = 10;
  localparam int Cn0Max = 255;
  localparam int Q15Width = 16;
  localparam int ProductWidth = Q15Width + 1 + PliWeightWidth;
  localparam int BufDepth = 8;
  localparam int TagWidth = $clog2(BufDepth);
  localparam int FillWidth = TagWidth + 1;
  localparam int IssueGap = 8;
  localparam int GapWidth = $clog2(IssueGap);
  localparam int RamDepth = 64;

  // Pipeline stages
  localparam int StageRead = 1;
  localparam int StageSum = 2;
  localparam int StageWrite = 4;
  localparam int StageAccum = 13;
  localparam int StageNorm = 15;
  localparam int StageDivide = 16;
  localparam int StageLog = StageDivide + QuotBits;
  localparam int StageWeight = StageLog + 1;
  localparam int StageFilter = StageWeight + 1;
  localparam int StageRound = StageFilter + 1;
  localparam int LastStage = StageRound + 1;

  typedef logic [TagWidth-1:0] tag_t;

  // Dump fields that travel with every stage
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [ChannelWidth-1:0] channel;
    logic restart;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic epoch;
    logic window_clear;
    logic block_end;
    logic window_end;
    logic no_value;
    logic pli_zero;
    logic pli_negative;
    logic ratio_zero;
    logic ratio_full;
    logic signed [ExpDiffWidth-1:0] exp_diff;
  } meta_t;

  // Channel state
  typedef struct packed {
    logic signed [SumWidth-1:0] sum_i;
    logic signed [SumWidth-1:0] sum_q;
  } sums_t;

  typedef struct packed {
    logic [WbpWidth-1:0] wbp;
    logic [CountWidth-1:0] block_count;
    logic [ElapsedWidth-1:0] elapsed;
    logic [DumpMsWidth-1:0] window_ms;
  } window_t;

  typedef struct packed {
    sums_t   sums;
    window_t window;
  } block_t;

  // Settings of one buffered result
  typedef struct packed {
    logic [Cn0MsWidth-1:0] cn0_ms;
    logic [3:0] pli_shift;
    logic signed [Q15Width-1:0] pli_thresh;
    logic [Cn0Width-1:0] cn0_thresh;
    logic [Cn0OffsetWidth-1:0] cn0_offset;
  } settings_t;

  // Lock fields of a finished result
  typedef struct packed {
    logic [LockWidth-1:0] lock;
    logic cn0_valid;
    logic [Cn0Width-1:0] cn0;
    logic signed [Q15Width-1:0] pli;
  } fields_t;

  // Stage registers
  typedef struct packed {
    logic signed [RailWidth-1:0] y_i;
    logic signed [RailWidth-1:0] y_q;
    logic [ExponentWidth-1:0] exponent;
  } s1_t;

  typedef struct packed {
    logic signed [RailWidth-1:0] y_i;
    logic signed [RailWidth-1:0] y_q;
    logic [ExponentWidth-1:0] exponent;
    logic [SquareWidth-1:0] p_i;
    logic [SquareWidth-1:0] p_q;
    sums_t sums;
    window_t window;
  } s2_t;

  typedef struct packed {
    logic [ExponentWidth-1:0] exponent;
    logic [SquareWidth-1:0] power;
    logic signed [SquareWidth-1:0] diff;
    sums_t sums;
    logic [CountWidth-1:0] block_count;
    logic [ElapsedWidth-1:0] elapsed;
    logic second_dump;
    logic [WbpWidth-1:0] wbp;
  } s3_t;

  typedef struct packed {
    sums_t sums;
    logic [CountWidth-1:0] block_count;
    logic [ElapsedWidth-1:0] elapsed;
    logic second_dump;
    logic [WbpWidth-WbpSplit-1:0] wbp_high;
    logic [WbpWidth-WbpSplit-1:0] wide_high;
    logic carry;
    logic [WbpSplit-1:0] wbp_low;
    logic [SquareWidth-1:0] magnitude;
    logic [SquareWidth-1:0] pli_den;
    logic [$clog2(SquareWidth)-1:0] pli_zeros;
  } s4_t;

  typedef struct packed {
    sums_t sums;
    logic [CountWidth-1:0] block_count;
    logic [WbpWidth-1:0] wbp;
  } s5_t;

  typedef struct packed {
    logic [MagWidth-1:0] mag_i;
    logic [MagWidth-1:0] mag_q;
    logic [KwLowWidth-1:0] kw_low;
    logic [KwHighWidth-1:0] kw_high;
    logic [WbpWidth-1:0] wbp;
  } s6_t;

  typedef struct packed {
    logic [2*HalfHigh-1:0] hh;
    logic [HalfHigh+HalfLow-1:0] hl;
    logic [2*HalfLow-1:0] ll;
  } partial_t;

  typedef struct packed {
    partial_t part_i;
    partial_t part_q;
    logic [PowerWidth-1:0] kw;
    logic [WbpWidth-1:0] wbp;
  } s7_t;

  typedef struct packed {
    logic [2*HalfHigh-1:0] hh;
    logic [HalfHigh+HalfLow:0] middle;
    logic [HalfLow:0] low;
  } folded_t;

  typedef struct packed {
    folded_t fold_i;
    folded_t fold_q;
    logic [PowerWidth-1:0] kw;
    logic [WbpWidth-1:0] wbp;
  } s8_t;

  typedef struct packed {
    logic [PowerWidth-1:0] square_i;
    logic [PowerWidth-1:0] square_q;
    logic [PowerWidth-1:0] kw;
    logic [WbpWidth-1:0]   wbp;
  } s9_t;

  typedef struct packed {
    logic [PowerSplit-1:0] nbp_low;
    logic carry;
    logic [PowerHigh-1:0] high_i;
    logic [PowerHigh-1:0] high_q;
    logic [PowerWidth-1:0] kw;
    logic [WbpWidth-1:0] wbp;
  } s10_t;

  typedef struct packed {
    logic [PowerWidth-1:0] nbp;
    logic [PowerWidth-1:0] kw;
    logic [WbpWidth-1:0]   wbp;
  } s11_t;

  typedef struct packed {
    logic [PowerSplit-1:0] n_low;
    logic n_borrow;
    logic [PowerSplit-1:0] d_low;
    logic d_borrow;
    logic [PowerHigh-1:0] nbp_high;
    logic [WbpWidth-PowerSplit-1:0] wbp_high;
    logic [PowerHigh-1:0] kw_high;
  } s12_t;

  typedef struct packed {
    logic signed [PowerWidth:0] n;
    logic [PowerWidth-1:0] d;
  } ratio_t;

  typedef struct packed {
    logic [PowerSplit-1:0] n_low;
    logic n_carry;
    logic [PowerWidth-PowerSplit:0] n_high;
    logic [PowerWidth-PowerSplit:0] acc_n_high;
    logic [PowerSplit-1:0] d_low;
    logic d_carry;
    logic [PowerHigh-1:0] d_high;
    logic [PowerHigh-1:0] acc_d_high;
  } s14_t;

  typedef struct packed {
    logic [MantWidth-1:0] num;
    logic [MantWidth-1:0] den;
  } div_in_t;

  typedef struct packed {
    logic signed [DbWidth-1:0] scaled;
    logic [LogBits-1:0] log;
    logic [OffsetBits-1:0] offset;
    logic [Cn0OffsetWidth-1:0] cn0_offset;
    logic signed [Q15Width-1:0] inst;
    logic signed [Q15Width-1:0] pli_old;
    logic [PliWeightWidth-1:0] weight;
  } s32_t;

  typedef struct packed {
    logic signed [DbWidth-1:0] x;
    logic signed [ProductWidth-1:0] product;
    logic signed [Q15Width-1:0] pli_old;
  } s33_t;

  typedef struct packed {
    logic signed [DbWidth-1:0] x;
    logic signed [Q15Width-1:0] pli;
    logic phase_lock;
  } s34_t;

  typedef struct packed {
    logic [Cn0Width-1:0] cn0_calc;
    logic [Cn0Width-1:0] cn0_old;
    logic signed [Q15Width-1:0] pli;
    logic phase_lock;
  } s35_t;

  // Result buffer
  result_t [BufDepth-1:0] entry_q;
  settings_t [BufDepth-1:0] cfg_q;
  fields_t [BufDepth-1:0] fields_q;
  logic [BufDepth-1:0] done_q;
  tag_t head_q;
  tag_t tail_q;
  logic [FillWidth-1:0] fill_q;
  logic [GapWidth-1:0] gap_q;
  logic take;
  logic give;

  // Channel state
  // The block and window totals sit in RAMs, which are cleared row by row after reset.
  logic clearing_q;
  logic [ChannelWidth-1:0] clear_row_q;
  logic block_req;
  logic block_we;
  logic [ChannelWidth-1:0] block_addr;
  block_t block_wdata;
  block_t block_rdata;
  logic totals_read;
  logic totals_write;
  logic totals_req;
  logic [ChannelWidth-1:0] totals_addr;
  ratio_t totals_wdata;
  ratio_t totals_rdata;
  logic signed [NumChannels-1:0][Q15Width-1:0] pli_q;
  logic [NumChannels-1:0][Cn0Width-1:0] cn0_q;

  // Pipeline registers
  meta_t [LastStage:StageRead] stage_meta_q;
  meta_t [LastStage:StageRead+1] meta_d;
  s1_t s1_q;
  s2_t s2_q;
  s2_t s2_d;
  s3_t s3_q;
  s3_t s3_d;
  s4_t s4_q;
  s4_t s4_d;
  s5_t s5_q;
  s5_t s5_d;
  s6_t s6_q;
  s6_t s6_d;
  s7_t s7_q;
  s7_t s7_d;
  s8_t s8_q;
  s8_t s8_d;
  s9_t s9_q;
  s9_t s9_d;
  s10_t s10_q;
  s10_t s10_d;
  s11_t s11_q;
  s11_t s11_d;
  s12_t s12_q;
  s12_t s12_d;
  ratio_t s13_q;
  ratio_t s13_d;
  s14_t s14_q;
  s14_t s14_d;
  ratio_t s15_q;
  ratio_t s15_d;
  div_in_t ratio_q;
  div_in_t ratio_d;
  div_in_t [StageDivide:StageWrite+1] pli_div_q;
  logic [QuotBits-1:0] ratio_quot;
  s32_t s32_q;
  s32_t s32_d;
  s33_t s33_q;
  s33_t s33_d;
  s34_t s34_q;
  s34_t s34_d;
  s35_t s35_q;
  s35_t s35_d;

  // Stage signals
  logic clear;
  logic [WbpWidth-1:0] wide;

  // The PLI quotient is taken to 2^-16 and its last bit dropped, so both dividers have one
  // latency. Only the top bits of the normalized ratio form the mantissas.
  // verilator lint_off UNUSEDSIGNAL
  logic [QuotBits-1:0] pli_quot;
  logic [PowerWidth-1:0] n_norm;
  logic [PowerWidth-1:0] d_norm;
  // verilator lint_on UNUSEDSIGNAL

  logic [ZerosWidth-1:0] n_zeros;
  logic [ZerosWidth-1:0] d_zeros;
  logic [SquareWidth-1:0] pli_den;
  logic [$clog2(SquareWidth)-1:0] pli_zeros;
  logic [ExpDiffWidth-1:0] d_high_borrow;
  logic window_end;
  logic block_end;
  ratio_t acc_old;
  logic accum_keep;
  logic signed [ExpDiffWidth-1:0] exp_final;
  logic [IndexWidth-1:0] log_index;
  logic [Q15Width-1:0] pli_mag;
  logic signed [Q15Width:0] pli_diff;
  logic signed [Q15Width-1:0] pli_step;
  logic signed [DbWidth-DbFracBits:0] rounded;
  logic cn0_valid;
  logic [Cn0Width-1:0] cn0_new;
  fields_t fields;

  // Take a result every IssueGap cycles while the buffer has room
  // The gap keeps two dumps of one channel out of each other's state update window.
  assign result_ready_o = !clearing_q && fill_q != FillWidth'(BufDepth) && gap_q == '0;
  assign take = result_valid_i && result_ready_o;
  assign lock_valid_o = fill_q != '0 && done_q[head_q];
  assign give = lock_valid_o && lock_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
      gap_q  <= '0;
    end else begin
      if (take) begin
        tail_q <= tail_q + tag_t'(1);
        gap_q  <= GapWidth'(IssueGap - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GapWidth'(1);
      end
      if (give) begin
        head_q <= head_q + tag_t'(1);
      end
      fill_q <= fill_q + FillWidth'(take) - FillWidth'(give);
    end
  end

  // Sweep the state RAMs after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      clearing_q  <= clear_row_q != ChannelWidth'(NumChannels - 1);
    end
  end

  // Keep the result and the settings in its buffer entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      cfg_q   <= '0;
    end else if (take) begin
      entry_q[tail_q] <= result_i;
      cfg_q[tail_q] <= '{
          cn0_ms: cfg_i.cn0_ms,
          pli_shift: cfg_i.pli_shift,
          pli_thresh: cfg_i.pli_thresh,
          cn0_thresh: cfg_i.cn0_thresh,
          cn0_offset: cfg_i.cn0_offset[result_i.channel]
      };
    end
  end

  // Register the prompt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_meta_q[StageRead] <= '0;
      s1_q <= '0;
    end else begin
      stage_meta_q[StageRead] <= '0;
      stage_meta_q[StageRead].valid <= take;
      stage_meta_q[StageRead].tag <= tail_q;
      stage_meta_q[StageRead].channel <= result_i.channel;
      stage_meta_q[StageRead].restart <= result_i.restart;
      stage_meta_q[StageRead].dump_ms <= result_i.dump_ms;
      stage_meta_q[StageRead].overlay_wipe <= result_i.overlay_wipe;
      stage_meta_q[StageRead].epoch <= result_i.info.ms_in_code == '0;
      s1_q.y_i <= result_i.prompt_i;
      s1_q.y_q <= result_i.prompt_q;
      s1_q.exponent <= result_i.exponent;
    end
  end

  // Square the prompt and read the channel's window
  always_comb begin
    s2_d.y_i = s1_q.y_i;
    s2_d.y_q = s1_q.y_q;
    s2_d.exponent = s1_q.exponent;
    s2_d.p_i = SquareWidth'(s1_q.y_i * s1_q.y_i);
    s2_d.p_q = SquareWidth'(s1_q.y_q * s1_q.y_q);
    s2_d.sums = block_rdata.sums;
    s2_d.window = block_rdata.window;
  end

  // Restart the window and add the prompt to the sums
  assign clear = stage_meta_q[StageSum].restart
      || (s2_q.window.elapsed != '0 && s2_q.window.window_ms != stage_meta_q[StageSum].dump_ms);

  always_comb begin
    logic signed [PromptWidth-1:0] prompt_i;
    logic signed [PromptWidth-1:0] prompt_q;

    prompt_i = PromptWidth'(s2_q.y_i) <<< s2_q.exponent;
    prompt_q = PromptWidth'(s2_q.y_q) <<< s2_q.exponent;
    s3_d.exponent = s2_q.exponent;
    s3_d.power = s2_q.p_i + s2_q.p_q;

    // While the overlay is wiped a negative in-phase rail counts as -1, so the indicator sees a
    // loop that settles half a cycle off.
    if (stage_meta_q[StageSum].overlay_wipe && s2_q.y_i < 0) begin
      s3_d.diff = -$signed(s2_q.p_i + s2_q.p_q);
    end else begin
      s3_d.diff = s2_q.p_i - s2_q.p_q;
    end
    s3_d.sums.sum_i = (clear ? '0 : s2_q.sums.sum_i) + SumWidth'(prompt_i);
    s3_d.sums.sum_q = (clear ? '0 : s2_q.sums.sum_q) + SumWidth'(prompt_q);
    s3_d.block_count = (clear ? '0 : s2_q.window.block_count) + CountWidth'(1);
    s3_d.elapsed = (clear ? '0 : s2_q.window.elapsed) + ElapsedWidth'(stage_meta_q[StageSum].dump_ms);
    s3_d.second_dump = !clear && s2_q.window.elapsed != '0;
    s3_d.wbp = clear ? '0 : s2_q.window.wbp;
  end

  // Scale the power and add its low half, normalize the PLI divisor
  assign wide = WbpWidth'(s3_q.power) << {s3_q.exponent, 1'b0};

  cg_lock_norm #(
      .Width(SquareWidth)
  ) u_pli_norm (
      .value_i(s3_q.power),
      .value_o(pli_den),
      .zeros_o(pli_zeros)
  );

  always_comb begin
    s4_d.sums = s3_q.sums;
    s4_d.block_count = s3_q.block_count;
    s4_d.elapsed = s3_q.elapsed;
    s4_d.second_dump = s3_q.second_dump;
    s4_d.wbp_high = s3_q.wbp[WbpWidth-1:WbpSplit];
    s4_d.wide_high = wide[WbpWidth-1:WbpSplit];
    {s4_d.carry, s4_d.wbp_low} = {1'b0, s3_q.wbp[WbpSplit-1:0]} + {1'b0, wide[WbpSplit-1:0]};
    s4_d.magnitude = s3_q.diff < 0 ? SquareWidth'(-s3_q.diff) : SquareWidth'(s3_q.diff);
    s4_d.pli_den = pli_den;
    s4_d.pli_zeros = pli_zeros;
  end

  // Finish the wideband power and find the end of the block and the window
  assign window_end = s4_q.second_dump
      && s4_q.elapsed >= ElapsedWidth'(cfg_q[stage_meta_q[StageWrite].tag].cn0_ms);
  assign block_end = window_end || (!stage_meta_q[StageWrite].overlay_wipe && stage_meta_q[StageWrite].epoch);

  always_comb begin
    s5_d.sums = s4_q.sums;
    s5_d.block_count = s4_q.block_count;
    s5_d.wbp = {s4_q.wbp_high + s4_q.wide_high + (WbpWidth - WbpSplit)'(s4_q.carry), s4_q.wbp_low};
  end

  // Read the block totals on the take and write them back
  // Takes are IssueGap cycles apart, so the write of one dump never meets the read of the next.
  assign block_we  = clearing_q || stage_meta_q[StageWrite].valid;
  assign block_req = block_we || take;

  always_comb begin
    if (clearing_q) begin
      block_addr = clear_row_q;
    end else if (stage_meta_q[StageWrite].valid) begin
      block_addr = stage_meta_q[StageWrite].channel;
    end else begin
      block_addr = result_i.channel;
    end
  end

  always_comb begin
    block_wdata = '0;
    if (!clearing_q) begin
      block_wdata.sums = block_end ? '0 : s5_d.sums;
      block_wdata.window.wbp = block_end ? '0 : s5_d.wbp;
      block_wdata.window.block_count = block_end ? '0 : s5_d.block_count;
      block_wdata.window.elapsed = window_end ? '0 : s4_q.elapsed;
      block_wdata.window.window_ms = stage_meta_q[StageWrite].dump_ms;
    end
  end

  cg_ram_sp #(
      .Depth     (NumChannels),
      .Width     ($bits(block_t)),
      .MacroDepth(RamDepth)
  ) u_block_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (block_req),
      .we_i   (block_we),
      .addr_i (block_addr),
      .wdata_i(block_wdata),
      .rdata_o(block_rdata)
  );

  // Take the magnitudes and the partial products of the block's count times power
  always_comb begin
    s6_d.mag_i = MagWidth'(s5_q.sums.sum_i < 0 ? -s5_q.sums.sum_i : s5_q.sums.sum_i);
    s6_d.mag_q = MagWidth'(s5_q.sums.sum_q < 0 ? -s5_q.sums.sum_q : s5_q.sums.sum_q);
    s6_d.kw_low = KwLowWidth'(s5_q.wbp[WbpSplit-1:0]) * KwLowWidth'(s5_q.block_count);
    s6_d.kw_high = KwHighWidth'(s5_q.wbp[WbpWidth-1:WbpSplit]) * KwHighWidth'(s5_q.block_count);
    s6_d.wbp = s5_q.wbp;
  end

  // Split each square into three products
  function automatic partial_t split_square(input logic [MagWidth-1:0] mag);
    logic [HalfHigh-1:0] high;
    logic [ HalfLow-1:0] low;

    high = mag[MagWidth-1:HalfLow];
    low = mag[HalfLow-1:0];
    split_square.hh = (2 * HalfHigh)'(high) * (2 * HalfHigh)'(high);
    split_square.hl = (HalfHigh + HalfLow)'(high) * (HalfHigh + HalfLow)'(low);
    split_square.ll = (2 * HalfLow)'(low) * (2 * HalfLow)'(low);
  endfunction

  always_comb begin
    s7_d.part_i = split_square(s6_q.mag_i);
    s7_d.part_q = split_square(s6_q.mag_q);
    s7_d.kw = {
      s6_q.kw_high + KwHighWidth'(s6_q.kw_low[KwLowWidth-1:WbpSplit]), s6_q.kw_low[WbpSplit-1:0]
    };
    s7_d.wbp = s6_q.wbp;
  end

  // Fold the cross product into the low product
  // The square is hh 2^34 + hl 2^18 + ll, so the bits above 17 are hh 2^16 + hl + (ll >> 18).
  function automatic folded_t fold_square(input partial_t part);
    fold_square.hh = part.hh;
    fold_square.middle = (HalfHigh + HalfLow + 1)'(part.hl)
        + (HalfHigh + HalfLow + 1)'(part.ll[2*HalfLow-1:HalfLow+1]);
    fold_square.low = part.ll[HalfLow:0];
  endfunction

  always_comb begin
    s8_d.fold_i = fold_square(s7_q.part_i);
    s8_d.fold_q = fold_square(s7_q.part_q);
    s8_d.kw = s7_q.kw;
    s8_d.wbp = s7_q.wbp;
  end

  // Assemble the squares
  function automatic logic [PowerWidth-1:0] join_square(input folded_t fold);
    logic [PowerHigh-1:0] high;

    high = PowerHigh'(fold.hh) + PowerHigh'(fold.middle[HalfHigh+HalfLow:HalfHigh]);
    join_square = {high, fold.middle[HalfHigh-1:0], fold.low};
  endfunction

  always_comb begin
    s9_d.square_i = join_square(s8_q.fold_i);
    s9_d.square_q = join_square(s8_q.fold_q);
    s9_d.kw = s8_q.kw;
    s9_d.wbp = s8_q.wbp;
  end

  // Add the squares into the narrowband power, low half first
  always_comb begin
    {s10_d.carry, s10_d.nbp_low} = {1'b0, s9_q.square_i[PowerSplit-1:0]}
        + {1'b0, s9_q.square_q[PowerSplit-1:0]};
    s10_d.high_i = s9_q.square_i[PowerWidth-1:PowerSplit];
    s10_d.high_q = s9_q.square_q[PowerWidth-1:PowerSplit];
    s10_d.kw = s9_q.kw;
    s10_d.wbp = s9_q.wbp;
  end

  always_comb begin
    s11_d.nbp = {s10_q.high_i + s10_q.high_q + PowerHigh'(s10_q.carry), s10_q.nbp_low};
    s11_d.kw  = s10_q.kw;
    s11_d.wbp = s10_q.wbp;
  end

  // Form the ratio's numerator and denominator, low half first
  always_comb begin
    logic [PowerSplit:0] n_low;
    logic [PowerSplit:0] d_low;

    n_low = {1'b0, s11_q.nbp[PowerSplit-1:0]} - {1'b0, s11_q.wbp[PowerSplit-1:0]};
    d_low = {1'b0, s11_q.kw[PowerSplit-1:0]} - {1'b0, s11_q.nbp[PowerSplit-1:0]};
    s12_d.n_low = n_low[PowerSplit-1:0];
    s12_d.n_borrow = n_low[PowerSplit];
    s12_d.d_low = d_low[PowerSplit-1:0];
    s12_d.d_borrow = d_low[PowerSplit];
    s12_d.nbp_high = s11_q.nbp[PowerWidth-1:PowerSplit];
    s12_d.wbp_high = s11_q.wbp[WbpWidth-1:PowerSplit];
    s12_d.kw_high = s11_q.kw[PowerWidth-1:PowerSplit];
  end

  always_comb begin
    logic [PowerHigh:0] n_high;
    logic [PowerHigh:0] d_high;

    n_high = {1'b0, s12_q.nbp_high} - (PowerHigh + 1)'(s12_q.wbp_high)
        - (PowerHigh + 1)'(s12_q.n_borrow);
    d_high = {1'b0, s12_q.kw_high} - {1'b0, s12_q.nbp_high} - (PowerHigh + 1)'(s12_q.d_borrow);
    s13_d.n = {n_high, s12_q.n_low};
    s13_d.d = {d_high[PowerHigh-1:0], s12_q.d_low};
    d_high_borrow = ExpDiffWidth'(d_high[PowerHigh]);
  end

  // Add the block to the window, low half first
  always_comb begin
    acc_old.n = stage_meta_q[StageAccum].window_clear ? '0 : totals_rdata.n;
    acc_old.d = stage_meta_q[StageAccum].window_clear ? '0 : totals_rdata.d;
    {s14_d.n_carry, s14_d.n_low} = {1'b0, s13_q.n[PowerSplit-1:0]}
        + {1'b0, acc_old.n[PowerSplit-1:0]};
    {s14_d.d_carry, s14_d.d_low} = {1'b0, s13_q.d[PowerSplit-1:0]}
        + {1'b0, acc_old.d[PowerSplit-1:0]};
    s14_d.n_high = s13_q.n[PowerWidth:PowerSplit];
    s14_d.acc_n_high = acc_old.n[PowerWidth:PowerSplit];
    s14_d.d_high = s13_q.d[PowerWidth-1:PowerSplit];
    s14_d.acc_d_high = acc_old.d[PowerWidth-1:PowerSplit];
  end

  always_comb begin
    s15_d.n = {
      s14_q.n_high + s14_q.acc_n_high + (PowerWidth - PowerSplit + 1)'(s14_q.n_carry), s14_q.n_low
    };
    s15_d.d = {s14_q.d_high + s14_q.acc_d_high + PowerHigh'(s14_q.d_carry), s14_q.d_low};
  end

  // Write the window totals back
  // A window cleared by a dump inside a block is written back as empty at once, because the
  // next block end reads the totals without the clear.
  assign accum_keep = stage_meta_q[StageAccum+1].block_end && !stage_meta_q[StageAccum+1].window_end;

  assign totals_read = stage_meta_q[StageAccum-1].valid;
  assign totals_write = stage_meta_q[StageAccum+1].valid
      && (stage_meta_q[StageAccum+1].block_end || stage_meta_q[StageAccum+1].window_clear);
  assign totals_req = clearing_q || totals_read || totals_write;

  always_comb begin
    if (clearing_q) begin
      totals_addr = clear_row_q;
    end else if (totals_write) begin
      totals_addr = stage_meta_q[StageAccum+1].channel;
    end else begin
      totals_addr = stage_meta_q[StageAccum-1].channel;
    end
  end

  assign totals_wdata.n = clearing_q || !accum_keep ? '0 : s15_d.n;
  assign totals_wdata.d = clearing_q || !accum_keep ? '0 : s15_d.d;

  cg_ram_sp #(
      .Depth     (NumChannels),
      .Width     ($bits(ratio_t)),
      .MacroDepth(RamDepth)
  ) u_totals_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (totals_req),
      .we_i   (clearing_q || totals_write),
      .addr_i (totals_addr),
      .wdata_i(totals_wdata),
      .rdata_o(totals_rdata)
  );

  // Normalize the ratio to two 32-bit mantissas
  cg_lock_norm #(
      .Width(PowerWidth)
  ) u_num_norm (
      .value_i(s15_q.n[PowerWidth-1:0]),
      .value_o(n_norm),
      .zeros_o(n_zeros)
  );

  cg_lock_norm #(
      .Width(PowerWidth)
  ) u_den_norm (
      .value_i(s15_q.d),
      .value_o(d_norm),
      .zeros_o(d_zeros)
  );

  assign ratio_d.num = n_norm[PowerWidth-1-:MantWidth];
  assign ratio_d.den = d_norm[PowerWidth-1-:MantWidth];

  // Carry the PLI mantissas to the dividers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pli_div_q <= '0;
    end else begin
      pli_div_q[StageWrite+1].num <= s4_q.magnitude << s4_q.pli_zeros;
      pli_div_q[StageWrite+1].den <= s4_q.pli_den;
      for (int stage = StageWrite + 2; stage <= StageDivide; stage++) begin
        pli_div_q[stage] <= pli_div_q[stage-1];
      end
    end
  end

  // Divide both ratios
  cg_lock_div #(
      .Width   (MantWidth),
      .QuotBits(QuotBits)
  ) u_ratio_div (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(stage_meta_q[StageDivide].valid),
      .num_i  (ratio_q.num),
      .den_i  (ratio_q.den),
      .quot_o (ratio_quot)
  );

  cg_lock_div #(
      .Width   (MantWidth),
      .QuotBits(QuotBits)
  ) u_pli_div (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(stage_meta_q[StageDivide].valid),
      .num_i  (pli_div_q[StageDivide].num),
      .den_i  (pli_div_q[StageDivide].den),
      .quot_o (pli_quot)
  );

  // Look up the logarithm and form the instantaneous PLI
  assign exp_final = ratio_quot[QuotBits-1] ? stage_meta_q[StageLog].exp_diff
      : stage_meta_q[StageLog].exp_diff - ExpDiffWidth'(1);
  assign log_index = ratio_quot[QuotBits-1] ? ratio_quot[FracWidth-1-:IndexWidth]
      : ratio_quot[FracWidth-2-:IndexWidth];
  assign pli_mag = pli_quot[QuotBits-1:1];

  always_comb begin
    logic [3:0] shift;

    shift = cfg_q[stage_meta_q[StageLog].tag].pli_shift;
    s32_d.scaled = DbWidth'(exp_final) * DbWidth'(Log2Db);
    s32_d.log = Log[log_index];
    s32_d.offset = Offset[stage_meta_q[StageLog].dump_ms];
    s32_d.cn0_offset = cfg_q[stage_meta_q[StageLog].tag].cn0_offset;
    if (stage_meta_q[StageLog].pli_zero) begin
      s32_d.inst = '0;
    end else if (stage_meta_q[StageLog].pli_negative) begin
      s32_d.inst = -$signed(pli_mag);
    end else begin
      s32_d.inst = pli_mag[Q15Width-1] ? Q15Width'({1'b0, {(Q15Width - 1) {1'b1}}}) : pli_mag;
    end
    s32_d.pli_old = stage_meta_q[StageLog].restart ? '0 : pli_q[stage_meta_q[StageLog].channel];
    if (shift < 4'(PliWeightWidth - 1) && PliWeightWidth'(stage_meta_q[StageLog].dump_ms) > (PliWeightWidth'(1) << shift)) begin
      s32_d.weight = PliWeightWidth'(1) << shift;
    end else begin
      s32_d.weight = PliWeightWidth'(stage_meta_q[StageLog].dump_ms);
    end
  end

  // Weight the PLI step by the dump period and sum the logarithm
  assign pli_diff = (Q15Width + 1)'(s32_q.inst) - (Q15Width + 1)'(s32_q.pli_old);

  always_comb begin
    s33_d.x = s32_q.scaled + DbWidth'(s32_q.log) + DbWidth'(s32_q.offset)
        + DbWidth'({s32_q.cn0_offset, {OffsetStepBits{1'b0}}});
    s33_d.product = ProductWidth'(pli_diff) * $signed({1'b0, s32_q.weight});
    s33_d.pli_old = s32_q.pli_old;
  end

  // Filter the PLI
  // The step can need 17 bits, but the sum stays between the old value and the instantaneous one,
  // so it is formed modulo 2^16.
  assign pli_step = Q15Width'(s33_q.product >>> cfg_q[stage_meta_q[StageFilter].tag].pli_shift);

  always_comb begin
    s34_d.x = s33_q.x;
    s34_d.pli = s33_q.pli_old + pli_step;
    s34_d.phase_lock = s34_d.pli > cfg_q[stage_meta_q[StageFilter].tag].pli_thresh;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pli_q <= '0;
    end else if (stage_meta_q[StageFilter].valid) begin
      pli_q[stage_meta_q[StageFilter].channel] <= s34_d.pli;
    end
  end

  // Round to whole dB-Hz and read the held value
  function automatic logic signed [DbWidth-DbFracBits:0] round_db(
      input logic signed [DbWidth-1:0] x);
    round_db = (DbWidth - DbFracBits + 1)'((x + DbWidth'(1 << (DbFracBits - 1))) >>> DbFracBits);
  endfunction

  assign rounded = round_db(s34_q.x);

  always_comb begin
    if (stage_meta_q[StageRound].ratio_zero || rounded < 0) begin
      s35_d.cn0_calc = '0;
    end else if (stage_meta_q[StageRound].ratio_full || rounded > (DbWidth - DbFracBits + 1)'(Cn0Max)) begin
      s35_d.cn0_calc = Cn0Width'(Cn0Max);
    end else begin
      s35_d.cn0_calc = Cn0Width'(rounded);
    end
    s35_d.cn0_old = stage_meta_q[StageRound].restart ? '0 : cn0_q[stage_meta_q[StageRound].channel];
    s35_d.pli = s34_q.pli;
    s35_d.phase_lock = s34_q.phase_lock;
  end

  // Hold the C/N0 and set the lock flags
  assign cn0_valid = stage_meta_q[LastStage].window_end && !stage_meta_q[LastStage].no_value;
  assign cn0_new   = cn0_valid ? s35_q.cn0_calc : s35_q.cn0_old;

  always_comb begin
    fields.lock[0] = s35_q.phase_lock;
    fields.lock[1] = cn0_new >= cfg_q[stage_meta_q[LastStage].tag].cn0_thresh;
    fields.cn0_valid = cn0_valid;
    fields.cn0 = cn0_new;
    fields.pli = s35_q.pli;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn0_q <= '0;
    end else if (stage_meta_q[LastStage].valid) begin
      cn0_q[stage_meta_q[LastStage].channel] <= cn0_new;
    end
  end

  // Finish the buffer entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_q <= '0;
      done_q   <= '0;
    end else begin
      if (take) begin
        done_q[tail_q] <= 1'b0;
      end
      if (stage_meta_q[LastStage].valid) begin
        fields_q[stage_meta_q[LastStage].tag] <= fields;
        done_q[stage_meta_q[LastStage].tag]   <= 1'b1;
      end
    end
  end

  // Present the oldest entry
  always_comb begin
    lock_o = '0;
    lock_o.tlp = entry_q[head_q];
    lock_o.lock = fields_q[head_q].lock;
    lock_o.cn0_valid = fields_q[head_q].cn0_valid;
    lock_o.cn0 = fields_q[head_q].cn0;
    lock_o.pli = fields_q[head_q].pli;
  end

  // Advance the dump fields and record the flags of each stage
  always_comb begin
    for (int stage = StageRead + 1; stage <= LastStage; stage++) begin
      meta_d[stage] = stage_meta_q[stage-1];
    end
    meta_d[StageWrite].pli_zero = s3_q.power == '0;
    meta_d[StageWrite].pli_negative = s3_q.diff < 0;
    meta_d[StageSum+1].window_clear = clear;
    meta_d[StageWrite+1].window_end = window_end;
    meta_d[StageWrite+1].block_end = block_end;
    meta_d[StageNorm+1].ratio_zero = s15_q.n[PowerWidth] || s15_q.n == '0;
    meta_d[StageNorm+1].ratio_full = s15_q.d == '0;
    meta_d[StageNorm+1].no_value = s15_q.n == '0 && s15_q.d == '0;
    meta_d[StageNorm+1].exp_diff = ExpDiffWidth'(d_zeros) - ExpDiffWidth'(n_zeros);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_meta_q[LastStage:StageRead+1] <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
      s7_q <= '0;
      s8_q <= '0;
      s9_q <= '0;
      s10_q <= '0;
      s11_q <= '0;
      s12_q <= '0;
      s13_q <= '0;
      s14_q <= '0;
      s15_q <= '0;
      ratio_q <= '0;
      s32_q <= '0;
      s33_q <= '0;
      s34_q <= '0;
      s35_q <= '0;
    end else begin
      stage_meta_q[LastStage:StageRead+1] <= meta_d;
      s2_q <= s2_d;
      s3_q <= s3_d;
      s4_q <= s4_d;
      s5_q <= s5_d;
      s6_q <= s6_d;
      s7_q <= s7_d;
      s8_q <= s8_d;
      s9_q <= s9_d;
      s10_q <= s10_d;
      s11_q <= s11_d;
      s12_q <= s12_d;
      s13_q <= s13_d;
      s14_q <= s14_d;
      s15_q <= s15_d;
      ratio_q <= ratio_d;
      s32_q <= s32_d;
      s33_q <= s33_d;
      s34_q <= s34_d;
      s35_q <= s35_d;
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold an offered result and a presented result until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid_i && !result_ready_o |=> result_valid_i && $stable(
      result_i
  ))
  else $error("TLP result changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   lock_valid_o && !lock_ready_i |=> lock_valid_o && $stable(
      lock_o
  ))
  else $error("lock result changed before it was taken");

  // Accept only prompts in range
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> result_i.exponent <= ExponentWidth'(MaxExponent)
                       && result_i.channel < ChannelWidth'(NumChannels))
  else $error("result with exponent %0d, channel %0d", result_i.exponent, result_i.channel);

  // Keep the buffer within its depth and finish entries in order
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FillWidth'(BufDepth))
  else $error("result buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_meta_q[LastStage].valid |-> !done_q[stage_meta_q[LastStage].tag] && fill_q != '0)
  else $error("entry %0d finished twice or while free", stage_meta_q[LastStage].tag);

  // Use each state RAM port once per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(take && stage_meta_q[StageWrite].valid))
  else $error("block RAM read and write in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(totals_read && totals_write))
  else $error("totals RAM read and write in one cycle");

  // Never see a wideband power below the narrowband power
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_meta_q[StageAccum-1].valid && stage_meta_q[StageAccum-1].block_end
                   |-> d_high_borrow == '0)
  else $error("negative ratio denominator on channel %0d", stage_meta_q[StageAccum-1].channel);

  // Divide only normalized mantissas
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_meta_q[StageDivide].valid && !stage_meta_q[StageDivide].pli_zero
                   |-> pli_div_q[StageDivide].den[MantWidth-1]
                       && pli_div_q[StageDivide].num <= pli_div_q[StageDivide].den)
  else $error("PLI division out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_meta_q[StageDivide].valid && stage_meta_q[StageDivide].window_end
                   && !stage_meta_q[StageDivide].ratio_zero && !stage_meta_q[StageDivide].ratio_full
                   |-> ratio_q.num[MantWidth-1] && ratio_q.den[MantWidth-1])
  else $error("C/N0 division of unnormalized mantissas");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_meta_q[StageLog].valid && stage_meta_q[StageLog].window_end
                   && !stage_meta_q[StageLog].ratio_zero && !stage_meta_q[StageLog].ratio_full
                   |-> ratio_quot >= QuotBits'(1 << (QuotBits - 2)))
  else $error("C/N0 quotient %0h below range", ratio_quot);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
