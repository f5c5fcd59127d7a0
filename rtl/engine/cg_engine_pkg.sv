// Correlator engine types

package cg_engine_pkg;

  // Wiped-off sample and tap product, -42 to 42
  localparam int WipeWidth = 7;

  // Taps of the pilot accumulator part, VE to VL
  localparam int PilotTaps = int'(cg_pkg::TAP_E6);

  // Code length in chips, up to 10 ms
  localparam int CodeLenWidth = cg_pkg::ChipWidth;

  // Position and NCO state of one slot
  typedef struct packed {
    logic [31:0] carr_phase;
    logic [31:0] carr_cycles;
    logic [31:0] code_frac;
    logic [cg_pkg::ChipWidth-1:0] chip;
    logic [cg_pkg::ChipInMsWidth-1:0] chip_in_ms;
    logic [cg_pkg::MsInCodeWidth-1:0] ms_in_code;
    logic [cg_pkg::Mod33Width-1:0] mod33;
    logic [31:0] period_count;
    logic [cg_pkg::OverlayIndexWidth-1:0] overlay_index;
    logic [cg_pkg::DumpMsWidth-1:0] ms_count;
    logic dump_due;
    logic rewound;
  } cg_nco_t;

  // Control state of one slot
  typedef struct packed {
    logic active;
    logic arming;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    logic [cg_pkg::DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic [cg_pkg::DumpMsWidth-1:0] next_dump_ms;
    logic next_wipe;
    logic next_valid;
    logic restart;
    logic [cg_pkg::CmdSeqWidth-1:0] cmd_seq;
    logic [cg_pkg::StateWidth-1:0] state;
    logic [cg_pkg::LockWidth-1:0] lock;
    logic [cg_pkg::Cn0Width-1:0] cn0;
  } cg_ctrl_t;

  // Host command parameters
  typedef struct packed {
    logic [cg_pkg::ApplyWidth-1:0] apply;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    logic [31:0] carr_phase;
    logic [31:0] code_frac;
    logic [cg_pkg::ChipInMsWidth-1:0] chip_in_ms;
    logic [cg_pkg::MsInCodeWidth-1:0] ms_in_code;
    logic signed [cg_pkg::TapOffsetWidth-1:0] code_step;
    logic [cg_pkg::OverlayIndexWidth-1:0] overlay_index;
    logic [31:0] period_count;
    logic [cg_pkg::DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic stage;
  } cg_cmd_param_t;

  // Pending host command, empty when the kind is CMD_NONE
  typedef struct packed {
    cg_pkg::cg_cmd_kind_e kind;
    cg_cmd_param_t param;
  } cg_cmd_t;

  // Dump record fields known at the start of the dump sample
  typedef struct packed {
    logic [cg_pkg::SampleWidth-1:0] sample;
    logic [31:0] period_count;
    logic [cg_pkg::MsInCodeWidth-1:0] ms_in_code;
    logic [cg_pkg::OverlayIndexWidth-1:0] overlay_index;
    logic signed [31:0] carr_freq;
    logic [31:0] code_freq;
    cg_pkg::cg_settings_t settings;
    logic [cg_pkg::DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic saturated;
    logic restart;
    logic [cg_pkg::CmdSeqWidth-1:0] cmd_seq;
    logic [cg_pkg::StateWidth-1:0] state;
    logic overlay_bit;
  } cg_dump_meta_t;

  // Complex value of one tap before accumulation
  typedef struct packed {
    logic signed [WipeWidth-1:0] i;
    logic signed [WipeWidth-1:0] q;
  } cg_wipe_t;

  // Channel flags, in CH_FLAGS bit order
  localparam int FlagDumpOverrun = 0;
  localparam int FlagLateUpdate = 1;
  localparam int FlagUpdateOverrun = 2;
  localparam int FlagUpdateDiscard = 3;
  localparam int NumFlags = 4;

  // Channel register offsets
  localparam logic [7:0] RegSetReplica = 8'h00;
  localparam logic [7:0] RegSetMaskLo = 8'h04;
  localparam logic [7:0] RegSetMaskHi = 8'h08;
  localparam logic [7:0] RegSetTaps = 8'h0C;
  localparam logic [7:0] RegSetTaps6 = 8'h10;
  localparam logic [7:0] RegSetWeights = 8'h14;
  localparam logic [7:0] RegSetTlp = 8'h18;
  localparam logic [7:0] RegSetCommit = 8'h1C;
  localparam logic [7:0] RegCmdApply = 8'h20;
  localparam logic [7:0] RegCmdCarrFreq = 8'h24;
  localparam logic [7:0] RegCmdCodeFreq = 8'h28;
  localparam logic [7:0] RegCmdCarrPhase = 8'h2C;
  localparam logic [7:0] RegCmdCodeFrac = 8'h30;
  localparam logic [7:0] RegCmdCodePos = 8'h34;
  localparam logic [7:0] RegCmdCodeStep = 8'h38;
  localparam logic [7:0] RegCmdOverlay = 8'h3C;
  localparam logic [7:0] RegCmdPeriod = 8'h40;
  localparam logic [7:0] RegCmdDump = 8'h44;
  localparam logic [7:0] RegCmdIssue = 8'h48;
  localparam logic [7:0] RegChStatus = 8'h50;
  localparam logic [7:0] RegChFlags = 8'h54;
  localparam logic [7:0] RegChCarrFreq = 8'h58;
  localparam logic [7:0] RegChCodeFreq = 8'h5C;
  localparam logic [7:0] RegMeasPeriod = 8'h60;
  localparam logic [7:0] RegMeasChip = 8'h64;
  localparam logic [7:0] RegMeasCodeFrac = 8'h68;
  localparam logic [7:0] RegMeasCycles = 8'h6C;
  localparam logic [7:0] RegMeasCarrFrac = 8'h70;
  localparam logic [7:0] RegMeasState = 8'h74;
  localparam logic [7:0] RegActBase = 8'h80;

  // Reset value of both setting sets
  localparam cg_pkg::cg_settings_t SettingsReset = '{
      pilot_sel: 2'd0,
      b6_blank: 1'b0,
      b6_invert: 1'b0,
      code_ms: 4'd4,
      overlay_len: 12'd25,
      mask: '0,
      off_ve: '0,
      off_e: '0,
      off_l: '0,
      off_vl: '0,
      off_e6: '0,
      off_l6: '0,
      rho: '0,
      beta: '0,
      tlp_mode: '0,
      coef_bank: 1'b0
  };

  // Decode a slot number to a one-hot select
  // A number past the last slot selects nothing, so a pick with it reads zero.
  function automatic logic [cg_pkg::NumSlots-1:0] slot_select(
      input logic [cg_pkg::SlotWidth-1:0] slot);
    logic [cg_pkg::NumSlots-1:0] select;
    for (int entry = 0; entry < cg_pkg::NumSlots; entry++) begin
      select[entry] = slot == cg_pkg::SlotWidth'(entry);
    end
    return select;
  endfunction

endpackage
