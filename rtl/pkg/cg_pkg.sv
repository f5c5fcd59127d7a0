// Chlef-GNSS package

package cg_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned num_engines;
    int unsigned slots_per_engine;
    int unsigned acc_width;
    int unsigned update_delay;
    int unsigned host_lead;
    int unsigned handoff_refill;
    int unsigned sample_fifo_depth;
    int unsigned pacer_interval;
    int unsigned pacer_fill;
    int unsigned gap_cycles;
    int unsigned code_words;
    int unsigned overlay_words;
    int unsigned code_macros;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned max_dump_ms;
    int unsigned max_code_ms;
    int unsigned max_overlay_len;
    int unsigned max_tap_offset;
  } cg_cfg_t;

  localparam cg_cfg_t CG_CFG = '{
      num_engines: 4,
      slots_per_engine: 10,
      acc_width: 26,
      update_delay: 512,
      host_lead: 64,
      handoff_refill: 32,
      sample_fifo_depth: 16,
      pacer_interval: 10,
      pacer_fill: 2,
      gap_cycles: 32,
      code_words: 320,
      overlay_words: 64,
      code_macros: 4,
      macro_depth: 2048,
      macro_width: 39,
      max_dump_ms: 20,
      max_code_ms: 10,
      max_overlay_len: 2048,
      max_tap_offset: 96
  };

  // Derived sizes
  // Some sizes serve only the units that are not built yet, so unused
  // package parameters are waived here.
  /* verilator lint_off UNUSEDPARAM */
  localparam int NumEngines = CG_CFG.num_engines;
  localparam int NumSlots = CG_CFG.slots_per_engine;
  localparam int NumChannels = NumEngines * NumSlots;
  localparam int AccWidth = CG_CFG.acc_width;
  localparam int NumTaps = 9;
  localparam int ChipsPerMs = 1023;
  localparam int MaskLen = 33;

  localparam int SlotWidth = $clog2(NumSlots);
  localparam int EngineWidth = $clog2(NumEngines);
  localparam int ChannelWidth = $clog2(NumChannels);
  localparam int ChipWidth = 14;
  localparam int ChipInMsWidth = 10;
  localparam int MsInCodeWidth = 4;
  localparam int Mod33Width = 6;
  localparam int OverlayIndexWidth = 11;
  localparam int OverlayLenWidth = 12;
  localparam int CodeWordWidth = 9;
  localparam int OverlayWordWidth = 6;
  localparam int DumpMsWidth = 5;
  localparam int SampleWidth = 64;
  localparam int ApplyWidth = 32;
  localparam int CmdSeqWidth = 4;
  localparam int StateWidth = 4;
  localparam int LockWidth = 2;
  localparam int Cn0Width = 8;
  localparam int Cn0MsWidth = 8;
  localparam int Cn0OffsetWidth = 8;
  localparam int TapOffsetWidth = 8;
  localparam int WeightWidth = 16;
  localparam int TlpModeWidth = 8;
  localparam int SampleBits = 4;
  localparam int AdcBits = 8;
  localparam int GainBits = 6;
  localparam int RepLatency = 3;
  localparam int IrqBits = 19;
  localparam int NumEvents = 2;
  /* verilator lint_on UNUSEDPARAM */

  // IRQ_STATUS bits
  // Units that are not built yet own some bits, so unused names are waived.
  /* verilator lint_off UNUSEDPARAM */
  localparam int IrqSampleGap = 0;
  localparam int IrqFifoOverflow = 1;
  localparam int IrqDumpOverrun = 2;
  localparam int IrqLateUpdate = 3;
  localparam int IrqUpdateOverrun = 4;
  localparam int IrqMeasReady = 5;
  localparam int IrqEpochDrop = 6;
  localparam int IrqStateChange = 7;
  localparam int IrqChannelLost = 8;
  localparam int IrqRing0Written = 9;
  localparam int IrqRing1Written = 10;
  localparam int IrqRing0Threshold = 11;
  localparam int IrqRing1Threshold = 12;
  localparam int IrqRingError = 13;
  localparam int IrqRecordDrop = 14;
  localparam int IrqEventMark = 15;
  localparam int IrqNotchLock = 16;
  localparam int IrqBlankRate = 17;
  localparam int IrqAcqDone = 18;
  /* verilator lint_on UNUSEDPARAM */

  // Bus widths
  localparam int HostAddrWidth = 20;
  localparam int HostDataWidth = 32;
  localparam int MemAddrWidth = 40;
  localparam int MemDataWidth = 64;
  localparam int MemIdWidth = 4;

  // Tap order in the dump record
  typedef enum logic [3:0] {
    TAP_VE = 4'd0,
    TAP_E  = 4'd1,
    TAP_P  = 4'd2,
    TAP_L  = 4'd3,
    TAP_VL = 4'd4,
    TAP_E6 = 4'd5,
    TAP_P6 = 4'd6,
    TAP_L6 = 4'd7,
    TAP_DP = 4'd8
  } cg_tap_e;

  // Pilot replica selection
  typedef enum logic [1:0] {
    PILOT_BOC11       = 2'd0,
    PILOT_BOC61       = 2'd1,
    PILOT_BOC11_BLANK = 2'd2,
    PILOT_BOC61_BLANK = 2'd3
  } cg_pilot_sel_e;

  // Host command kinds
  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_HANDOFF = 2'd1,
    CMD_NCO     = 2'd2,
    CMD_STOP    = 2'd3
  } cg_cmd_kind_e;

  // Channel states carried by updates
  typedef enum logic [3:0] {
    CH_IDLE    = 4'd0,
    CH_WAIT    = 4'd1,
    CH_PULL_IN = 4'd2,
    CH_OVERLAY = 4'd3,
    CH_LOCK    = 4'd4,
    CH_REACQ   = 4'd5,
    CH_LOST    = 4'd6
  } cg_chan_state_e;

  // AXI4-Lite host slave
  typedef struct packed {
    logic [HostAddrWidth-1:0] awaddr;
    logic [2:0] awprot;
    logic awvalid;
    logic [HostDataWidth-1:0] wdata;
    logic [HostDataWidth/8-1:0] wstrb;
    logic wvalid;
    logic bready;
    logic [HostAddrWidth-1:0] araddr;
    logic [2:0] arprot;
    logic arvalid;
    logic rready;
  } cg_axil_req_t;

  typedef struct packed {
    logic awready;
    logic wready;
    logic [1:0] bresp;
    logic bvalid;
    logic arready;
    logic [HostDataWidth-1:0] rdata;
    logic [1:0] rresp;
    logic rvalid;
  } cg_axil_rsp_t;

  // AXI4 write-only memory master
  typedef struct packed {
    logic [MemIdWidth-1:0] awid;
    logic [MemAddrWidth-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic awvalid;
    logic [MemDataWidth-1:0] wdata;
    logic [MemDataWidth/8-1:0] wstrb;
    logic wlast;
    logic wvalid;
    logic bready;
  } cg_axi_wr_req_t;

  typedef struct packed {
    logic awready;
    logic wready;
    logic [MemIdWidth-1:0] bid;
    logic [1:0] bresp;
    logic bvalid;
  } cg_axi_wr_rsp_t;

  // Waive the response codes in builds without a bus port.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  /* verilator lint_on UNUSEDPARAM */

  // Internal register bus
  typedef struct packed {
    logic valid;
    logic write;
    logic [HostAddrWidth-1:0] addr;
    logic [HostDataWidth-1:0] wdata;
  } cg_reg_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [HostDataWidth-1:0] rdata;
  } cg_reg_rsp_t;

  // Requantized sample from the front end
  typedef struct packed {
    logic valid;
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
  } cg_sample_t;

  // Sample strobe from the timebase to the engines
  typedef struct packed {
    logic valid;
    logic [SampleWidth-1:0] index;
    logic epoch;
    logic epoch_bank;
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
  } cg_strobe_t;

  // Shadowed per-channel settings
  typedef struct packed {
    logic [1:0] pilot_sel;
    logic b6_blank;
    logic b6_invert;
    logic [MsInCodeWidth-1:0] code_ms;
    logic [OverlayLenWidth-1:0] overlay_len;
    logic [MaskLen-1:0] mask;
    logic signed [TapOffsetWidth-1:0] off_ve;
    logic signed [TapOffsetWidth-1:0] off_e;
    logic signed [TapOffsetWidth-1:0] off_l;
    logic signed [TapOffsetWidth-1:0] off_vl;
    logic signed [TapOffsetWidth-1:0] off_e6;
    logic signed [TapOffsetWidth-1:0] off_l6;
    logic signed [WeightWidth-1:0] rho;
    logic signed [WeightWidth-1:0] beta;
    logic [TlpModeWidth-1:0] tlp_mode;
    logic coef_bank;
  } cg_settings_t;

  // One complex accumulator
  typedef struct packed {
    logic signed [AccWidth-1:0] i;
    logic signed [AccWidth-1:0] q;
  } cg_acc_t;

  // Dump record from an engine
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [SampleWidth-1:0] sample;
    logic [31:0] period_count;
    logic [MsInCodeWidth-1:0] ms_in_code;
    logic [OverlayIndexWidth-1:0] overlay_index;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    cg_settings_t settings;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic saturated;
    logic restart;
    logic [CmdSeqWidth-1:0] cmd_seq;
    logic [StateWidth-1:0] state;
    logic overlay_bit;
    cg_acc_t [NumTaps-1:0] acc;
  } cg_dump_t;

  // Coefficient bank of a dump, from its emission to the end of its loop processing
  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
    logic coef_bank;
  } cg_coef_use_t;

  localparam int NumCoefBanks = 2;

  // Banks that each channel holds, and the dumps that each engine emits
  typedef logic [NumChannels-1:0][NumCoefBanks-1:0] cg_coef_hold_t;
  typedef cg_coef_use_t [NumEngines-1:0] cg_coef_uses_t;

  // Loop update record to an engine
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [ApplyWidth-1:0] apply;
    logic [CmdSeqWidth-1:0] cmd_seq;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    logic signed [TapOffsetWidth-1:0] code_step;
    logic signed [31:0] carr_step;
    logic [OverlayIndexWidth-1:0] overlay_step;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic [StateWidth-1:0] state;
    logic [LockWidth-1:0] lock;
    logic [Cn0Width-1:0] cn0;
  } cg_update_t;

  // Dump fields that pass through the TLP to the lock estimators and the controller
  typedef struct packed {
    logic [StateWidth-1:0] state;
    logic [MsInCodeWidth-1:0] ms_in_code;
    logic [OverlayIndexWidth-1:0] overlay_index;
    logic overlay_bit;
    logic [MsInCodeWidth-1:0] code_ms;
    logic [OverlayLenWidth-1:0] overlay_len;
    logic signed [TapOffsetWidth-1:0] off_ve;
    logic signed [TapOffsetWidth-1:0] off_vl;
    logic saturated;
    logic signed [15:0] ve_i;
    logic signed [15:0] ve_q;
    logic signed [15:0] p_i;
    logic signed [15:0] p_q;
    logic signed [15:0] vl_i;
    logic signed [15:0] vl_q;
  } cg_loop_info_t;

  // Tracking-loop processor result for one dump
  typedef struct packed {
    cg_loop_info_t info;
    logic [ChannelWidth-1:0] channel;
    logic [SampleWidth-1:0] sample;
    logic [CmdSeqWidth-1:0] cmd_seq;
    logic restart;
    logic closed_loop;
    logic [3:0] exponent;
    logic signed [15:0] prompt_i;
    logic signed [15:0] prompt_q;
    logic signed [31:0] phase_error;
    logic signed [31:0] freq_error;
    logic signed [17:0] code_error;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    logic signed [31:0] carr_step;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
  } cg_tlp_result_t;

  // Lock estimator settings, common ones and the C/N0 offset of every channel
  typedef struct packed {
    logic [Cn0MsWidth-1:0] cn0_ms;
    logic [3:0] pli_shift;
    logic signed [15:0] pli_thresh;
    logic [Cn0Width-1:0] cn0_thresh;
    logic [NumChannels-1:0][Cn0OffsetWidth-1:0] cn0_offset;
  } cg_lock_cfg_t;

  // Lock estimator result for one dump, on to the channel controller
  typedef struct packed {
    cg_tlp_result_t tlp;
    logic [LockWidth-1:0] lock;
    logic cn0_valid;
    logic [Cn0Width-1:0] cn0;
    logic signed [15:0] pli;
  } cg_lock_result_t;

  // Measurement latch of one slot
  typedef struct packed {
    logic active;
    logic [StateWidth-1:0] state;
    logic [LockWidth-1:0] lock;
    logic [Cn0Width-1:0] cn0;
    logic [31:0] period_count;
    logic [ChipWidth-1:0] chip;
    logic [31:0] code_frac;
    logic [31:0] carr_cycles;
    logic [31:0] carr_frac;
  } cg_meas_t;

  // Engine to replica generator, one slot per cycle
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic load;
    logic hold;
    logic [ChipWidth-1:0] chip;
    logic [Mod33Width-1:0] mod33;
    logic [31:0] frac;
    logic [OverlayIndexWidth-1:0] overlay_index;
    logic overlay_wipe;
    logic overlay_step;
    cg_settings_t settings;
  } cg_rep_req_t;

  // Replica value of one tap
  typedef struct packed {
    logic nonzero;
    logic negative;
  } cg_rep_val_t;

  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic overlay;
    cg_rep_val_t [NumTaps-1:0] tap;
  } cg_rep_rsp_t;

  // Code memory regions
  typedef enum logic [1:0] {
    REGION_PILOT   = 2'd0,
    REGION_DATA    = 2'd1,
    REGION_OVERLAY = 2'd2
  } cg_region_e;

  // Window refill request and data
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic [1:0] region;
    logic [CodeWordWidth-1:0] word;
    logic [3:0] tag;
  } cg_refill_req_t;

  typedef struct packed {
    logic ready;
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic [3:0] tag;
    logic [31:0] data;
  } cg_refill_rsp_t;

  // Acquisition read port of the code memory
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic [CodeWordWidth-1:0] word;
  } cg_acq_rd_req_t;

  typedef struct packed {
    logic ready;
    logic valid;
    logic [31:0] data;
  } cg_acq_rd_rsp_t;

  // Record writer and timebase marks
  // Waive the sizes that only the record writer's assertions read.
  /* verilator lint_off UNUSEDPARAM */
  localparam int NumRings = 2;
  localparam int RingPtrWidth = 20;
  localparam int UnitAddrWidth = MemAddrWidth - 6;
  localparam int RecUnitsWidth = 5;
  localparam int MarkCycleWidth = 4;
  localparam int MarkCountWidth = 16;
  /* verilator lint_on UNUSEDPARAM */

  // Sample time at the ADC port
  // The pacer starts a run when the FIFO shows its second sample, so a sample reaches its strobe
  // two ADC periods, the pointer crossing, the cleaning chain and the timebase after the port.
  localparam int AdcPeriodCycles = 10;
  localparam int FifoShowCycles = 3;
  localparam int ChainCycles = 26;
  localparam int StrobeCycles = 2;
  localparam int PortLatency = AdcPeriodCycles * CG_CFG.pacer_fill + FifoShowCycles +
      ChainCycles + StrobeCycles;
  localparam int PpsLead = (PortLatency + AdcPeriodCycles - 1) / AdcPeriodCycles;

  // Time stamp of one event mark
  typedef struct packed {
    logic [SampleWidth-1:0] sample;
    logic [MarkCycleWidth-1:0] cycle;
    logic valid;
    logic [MarkCountWidth-1:0] count;
  } cg_mark_t;

  // Dump fields kept for a dump record
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [SampleWidth-1:0] sample;
    logic [31:0] period_count;
    logic [MsInCodeWidth-1:0] ms_in_code;
    logic [OverlayIndexWidth-1:0] overlay_index;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    logic [1:0] pilot_sel;
    logic b6_blank;
    logic b6_invert;
    logic [MsInCodeWidth-1:0] code_ms;
    logic [TlpModeWidth-1:0] tlp_mode;
    logic coef_bank;
    logic signed [WeightWidth-1:0] rho;
    logic signed [WeightWidth-1:0] beta;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic saturated;
    logic restart;
    logic [CmdSeqWidth-1:0] cmd_seq;
    logic [StateWidth-1:0] state;
    logic overlay_bit;
    cg_acc_t [NumTaps-1:0] acc;
  } cg_rec_dump_t;

  // Front-end chain
  localparam int FeWordBits = 12;

  // Cleaned sample for the acquisition engine
  typedef struct packed {
    logic valid;
    logic [SampleWidth-1:0] index;
    logic signed [FeWordBits-1:0] i;
    logic signed [FeWordBits-1:0] q;
  } cg_fe_tap_t;

  // Sample word between the chain stages
  typedef struct packed {
    logic valid;
    logic commit;
    logic signed [FeWordBits-1:0] i;
    logic signed [FeWordBits-1:0] q;
  } cg_fe_word_t;

  // Notch settings
  typedef struct packed {
    logic [1:0] mode;
    logic [7:0] radius;
    logic [4:0] mu;
    logic [3:0] power_shift;
    logic signed [15:0] init_re;
    logic signed [15:0] init_im;
    logic [31:0] threshold;
  } cg_fe_notch_cfg_t;

  // Notch state handed to the next notch with each sample
  typedef struct packed {
    logic adapting;
    logic locked;
    logic signed [15:0] z_re;
    logic signed [15:0] z_im;
  } cg_fe_peer_t;

  // Error of the last notch, handed back to the first one
  typedef struct packed {
    logic adapting;
    logic signed [15:0] e_re;
    logic signed [15:0] e_im;
  } cg_fe_cascade_t;

  // Blanker settings
  typedef struct packed {
    logic enable;
    logic auto_threshold;
    logic [11:0] threshold;
    logic [7:0] hold;
    logic [7:0] factor;
    logic [15:0] rate_limit;
    logic [4:0] window;
  } cg_fe_blank_cfg_t;

  // AGC and requantizer settings
  typedef struct packed {
    logic enable;
    logic freeze;
    logic [4:0] window;
    logic [7:0] low;
    logic [7:0] high;
    logic [7:0] target_low;
    logic [7:0] target_high;
  } cg_fe_agc_cfg_t;

endpackage
