// Channel controller types

package cg_ctrl_pkg;

  import cg_pkg::*;

  localparam int PatternEntries = 8;
  localparam int PatternIndexWidth = $clog2(PatternEntries);
  localparam int EntryWidth = PatternIndexWidth + 1;
  localparam int OffsetWidth = 24;
  localparam int MaxSearchLen = 32;
  localparam int RotationWidth = $clog2(MaxSearchLen);
  localparam int CountWidth = 8;
  localparam int PullWidth = 16;
  localparam int PliWidth = 16;

  // Outcome of an overlay decision
  typedef enum logic [1:0] {
    OUTCOME_NONE    = 2'd0,
    OUTCOME_SUCCESS = 2'd1,
    OUTCOME_FAILURE = 2'd2
  } outcome_e;

  // One reacquisition pattern entry
  typedef struct packed {
    logic signed [OffsetWidth-1:0] offset;
    logic signed [TapOffsetWidth-1:0] step;
  } pattern_t;

  // Common controller settings
  typedef struct packed {
    logic [CountWidth-1:0] pull_qual;
    logic [PullWidth-1:0] pull_timeout;
    logic [CountWidth-1:0] ovl_confirm;
    logic [4:0] ovl_errors;
    logic [CountWidth-1:0] loss_ms;
    logic [CountWidth-1:0] bump_thresh;
    logic [EntryWidth-1:0] reacq_len;
    logic [CountWidth-1:0] reacq_dwell;
    pattern_t [PatternEntries-1:0] pattern;
  } ctrl_cfg_t;

  // Settings of one channel
  typedef struct packed {
    logic [DumpMsWidth-1:0] track_ms;
    logic overlay_search;
  } chan_cfg_t;

  // Live counters of one channel
  typedef struct packed {
    logic [PullWidth-1:0]  pull_count;
    logic [CountWidth-1:0] qual;
    logic [CountWidth-1:0] loss;
    logic [CountWidth-1:0] early;
    logic [CountWidth-1:0] late;
    logic [CountWidth-1:0] ovl_count;
    logic [CountWidth-1:0] ovl_agree;
  } counters_t;

  // Overlay collection of one channel
  typedef struct packed {
    logic [MaxSearchLen-1:0] signs;
    logic [MaxSearchLen-1:0] bits;
  } collect_t;

  // Last good frequency words
  typedef struct packed {
    logic signed [31:0] carr;
    logic [31:0] code;
  } good_t;

  // Last overlay decision
  typedef struct packed {
    logic [RotationWidth-1:0] rotation;
    logic inverted;
    outcome_e outcome;
    logic [CountWidth-1:0] errors;
    logic [CountWidth-1:0] periods;
  } decision_t;

  // Reacquisition position, last state and statistics
  typedef struct packed {
    logic [EntryWidth-1:0] next_entry;
    logic [CountWidth-1:0] dwell;
    logic [StateWidth-1:0] last_state;
    decision_t decision;
    logic [CountWidth-1:0] early_jumps;
    logic [CountWidth-1:0] late_jumps;
    logic [CountWidth-1:0] lock_entries;
    logic [CountWidth-1:0] reacq_entries;
    logic [CountWidth-1:0] ovl_fails;
    logic [CountWidth-1:0] recoveries;
  } progress_t;

  // Lock estimator fields of the last result
  typedef struct packed {
    logic [LockWidth-1:0] lock;
    logic [Cn0Width-1:0] cn0;
    logic signed [PliWidth-1:0] pli;
  } lock_status_t;

  // Everything the controller keeps for one channel
  typedef struct packed {
    counters_t counters;
    collect_t collect;
    good_t good;
    progress_t progress;
    lock_status_t lock_status;
  } record_t;

  // Overlay winner
  typedef struct packed {
    logic [RotationWidth-1:0] rotation;
    logic inverted;
    logic [CountWidth-1:0] errors;
  } winner_t;

endpackage
