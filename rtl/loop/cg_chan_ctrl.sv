// Channel controller

module cg_chan_ctrl
  import cg_pkg::*;
  import cg_ctrl_pkg::*;
#(
    parameter type lock_t    = cg_pkg::cg_lock_result_t,
    parameter type update_t  = cg_pkg::cg_update_t,
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // The controller reads the prompt's in-phase rail, the words and the pass-through fields,
    // but not the discriminator outputs, the exponent or the saturation flag.
    // verilator lint_off UNUSEDSIGNAL
    input  lock_t                lock_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 lock_valid_i,
    output logic                 lock_ready_o,
    output update_t              update_o,
    output logic                 update_valid_o,
    input  logic                 update_ready_i,
    input  reg_req_t             reg_req_i,
    output reg_rsp_t             reg_rsp_o,
    output cg_pkg::cg_lock_cfg_t lock_cfg_o,
    output logic                 state_change_evt_o,
    output logic                 lost_evt_o
);

  localparam int Stages = 6;
  localparam int RecordWidth = $bits(record_t);
  localparam int RamDepth = 64;
  localparam int PowerWidth = 32;
  localparam int SquareWidth = 31;
  localparam logic [1:0] BothLocks = 2'b11;
  localparam int CodeLockBit = 1;
  localparam logic [31:0] HalfCycle = 32'h8000_0000;
  localparam int TrackCases = 2 ** DumpMsWidth;
  localparam int CodeCases = 2 ** MsInCodeWidth;

  // Mark the track periods that are whole code periods
  typedef logic [TrackCases-1:0][CodeCases-1:0] multiple_t;

  function automatic multiple_t build_multiples();
    multiple_t table_bits;
    table_bits = '0;
    for (int track = 1; track < TrackCases; track++) begin
      for (int code = 0; code < CodeCases; code++) begin
        table_bits[track][code] = code == 0 || track % code == 0;
      end
    end
    return table_bits;
  endfunction

  localparam multiple_t Multiples = build_multiples();

  // Values prepared in the first stage
  typedef struct packed {
    logic processed;
    logic [StateWidth-1:0] state;
    record_t base;
    logic [PullWidth-1:0] pull_next;
    logic [CountWidth-1:0] qual_next;
    logic [CountWidth-1:0] loss_next;
    logic [CountWidth-1:0] dwell_next;
    collect_t collect_next;
    logic [CountWidth-1:0] count_next;
    logic [CountWidth-1:0] agree_next;
    logic [CountWidth-1:0] periods;
    logic search;
    logic pull_ready;
    logic pull_expired;
    logic loss_trip;
    logic overlay_used;
    logic overlay_done;
    logic recovered;
    logic entry_due;
    logic entries_used;
    logic signed [31:0] carr_start;
    logic signed [31:0] carr_hold;
    logic signed [TapOffsetWidth-1:0] step_start;
    logic [DumpMsWidth-1:0] track_ms;
    logic [CountWidth-1:0] bump_thresh;
    logic [4:0] ovl_errors;
    update_t base_update;
  } prep_t;

  // Bump-jump outcome
  typedef struct packed {
    logic [CountWidth-1:0] early;
    logic [CountWidth-1:0] late;
    logic jump_early;
    logic jump_late;
  } bump_t;

  logic clearing_q;
  logic [ChannelWidth-1:0] clear_row_q;
  logic [Stages-1:0] stage_q;
  logic busy;
  logic take;

  lock_t in_q;
  record_t record_q;
  chan_cfg_t chan_cfg_q;

  ctrl_cfg_t ctrl_cfg;
  chan_cfg_t [NumChannels-1:0] chan_cfg;
  logic [ChannelWidth-1:0] read_channel;
  logic read_fetch;
  logic ram_req;
  logic ram_we;
  logic [ChannelWidth-1:0] ram_channel;
  record_t ram_wdata;
  record_t ram_rdata;

  prep_t prep;
  prep_t prep_q;
  logic [SquareWidth-1:0] square_ve_i_q;
  logic [SquareWidth-1:0] square_ve_q_q;
  logic [SquareWidth-1:0] square_p_i_q;
  logic [SquareWidth-1:0] square_p_q_q;
  logic [SquareWidth-1:0] square_vl_i_q;
  logic [SquareWidth-1:0] square_vl_q_q;
  logic [PowerWidth-1:0] power_early_q;
  logic [PowerWidth-1:0] power_prompt_q;
  logic [PowerWidth-1:0] power_late_q;
  logic early_wins_q;
  logic late_wins_q;
  bump_t bump;
  bump_t bump_q;

  logic overlay_valid;
  winner_t winner;

  record_t next_record;
  update_t next_update;
  logic [StateWidth-1:0] next_state;
  logic write_back;

  logic out_valid_q;
  update_t out_q;
  logic out_change_q;
  logic out_lost_q;
  logic handoff;

  // Clear the records after reset and count the pass
  // One result is in flight at a time, so every result reads the record that the previous
  // result of its channel wrote and no forwarding is needed. The pass takes eight cycles
  // against the 64 of the budget.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
      stage_q     <= '0;
    end else begin
      if (clearing_q) begin
        clear_row_q <= clear_row_q + 1'b1;
        clearing_q  <= clear_row_q != ChannelWidth'(NumChannels - 1);
      end
      stage_q <= {stage_q[Stages-2:0], take};
    end
  end

  assign busy = |stage_q;
  assign lock_ready_o = !clearing_q && !busy && !out_valid_q;
  assign take = lock_valid_i && lock_ready_o;

  // Share the record RAM
  // The clear sweep comes first, then the pass, and the registers take the free cycles.
  assign write_back = stage_q[Stages-1];
  assign ram_req = clearing_q || take || write_back || read_fetch;
  assign ram_we = clearing_q || write_back;

  always_comb begin
    if (clearing_q) begin
      ram_channel = clear_row_q;
    end else if (write_back) begin
      ram_channel = in_q.tlp.channel;
    end else if (take) begin
      ram_channel = lock_i.tlp.channel;
    end else begin
      ram_channel = read_channel;
    end
  end

  cg_ram_sp #(
      .Depth     (NumChannels),
      .Width     (RecordWidth),
      .MacroDepth(RamDepth)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_channel),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Capture the result, then the channel's record
  always_ff @(posedge clk) begin
    if (take) begin
      in_q       <= lock_i;
      chan_cfg_q <= chan_cfg[lock_i.tlp.channel];
    end
    if (stage_q[0]) begin
      record_q <= ram_rdata;
    end
  end

  // Count up to the largest value
  function automatic logic [CountWidth-1:0] count_up(input logic [CountWidth-1:0] value);
    return value + CountWidth'(value != '1);
  endfunction

  function automatic logic [CountWidth-1:0] add_ms(input logic [CountWidth-1:0] value,
                                                   input logic [DumpMsWidth-1:0] dump_ms);
    logic [CountWidth:0] sum;

    sum = {1'b0, value} + (CountWidth + 1)'(dump_ms);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Prepare the counters, the overlay collection and the words
  always_comb begin
    logic [StateWidth-1:0] state;
    logic both_locks;
    logic sign;
    logic bit_value;
    logic [PatternIndexWidth-1:0] entry;
    logic [PatternIndexWidth-1:0] held_entry;

    state = in_q.tlp.info.state;
    both_locks = in_q.lock == BothLocks;

    prep = '0;
    prep.state = state;
    prep.processed = state >= CH_PULL_IN && state <= CH_REACQ && in_q.tlp.closed_loop;

    // Clear on restart, then capture the good words
    if (!in_q.tlp.restart) begin
      prep.base = record_q;
    end
    if (in_q.tlp.restart || (state >= CH_PULL_IN && state <= CH_LOCK && both_locks)) begin
      prep.base.good.carr = in_q.tlp.carr_freq;
      prep.base.good.code = in_q.tlp.code_freq;
    end
    prep.base.lock_status.lock = in_q.lock;
    prep.base.lock_status.cn0 = in_q.cn0;
    prep.base.lock_status.pli = in_q.pli;

    // Take the pattern entry after the restart clear, so a restarted channel begins at entry 0
    entry = prep.base.progress.next_entry[PatternIndexWidth-1:0];
    held_entry = entry - 1'b1;

    // Step the counters
    prep.pull_next = prep.base.counters.pull_count +
        PullWidth'(prep.base.counters.pull_count != '1);
    prep.qual_next = both_locks ? count_up(prep.base.counters.qual) : '0;
    prep.loss_next = both_locks ? '0 : add_ms(prep.base.counters.loss, in_q.tlp.dump_ms);
    prep.dwell_next = count_up(prep.base.progress.dwell);

    prep.pull_ready = prep.qual_next >= ctrl_cfg.pull_qual &&
        in_q.tlp.info.ms_in_code == in_q.tlp.info.code_ms - 1'b1;
    prep.pull_expired = prep.pull_next >= ctrl_cfg.pull_timeout;
    prep.loss_trip = !both_locks && prep.loss_next >= ctrl_cfg.loss_ms;

    // Collect one overlay period
    sign = in_q.tlp.prompt_i < 0;
    bit_value = in_q.tlp.info.overlay_bit;
    prep.search = chan_cfg_q.overlay_search &&
        in_q.tlp.info.overlay_len <= OverlayLenWidth'(MaxSearchLen);
    prep.overlay_used = 5'(in_q.tlp.dump_ms) == 5'(in_q.tlp.info.code_ms) && !in_q.tlp.overlay_wipe;
    prep.collect_next = prep.base.collect;
    prep.count_next = prep.base.counters.ovl_count + 1'b1;
    prep.agree_next = prep.base.counters.ovl_agree;
    if (prep.search) begin
      if (prep.base.counters.ovl_count < CountWidth'(MaxSearchLen)) begin
        prep.collect_next.signs[prep.base.counters.ovl_count[RotationWidth-1:0]] = sign;
        prep.collect_next.bits[prep.base.counters.ovl_count[RotationWidth-1:0]]  = bit_value;
      end
      prep.periods = CountWidth'(in_q.tlp.info.overlay_len);
      prep.overlay_done = prep.count_next >= prep.periods;
    end else begin
      prep.agree_next = prep.base.counters.ovl_agree + CountWidth'(sign == bit_value);
      prep.periods = prep.count_next;
      prep.overlay_done = prep.count_next >= ctrl_cfg.ovl_confirm;
    end

    // Look up the reacquisition pattern
    prep.recovered = in_q.cn0_valid && in_q.lock[CodeLockBit];
    prep.entry_due = prep.dwell_next >= ctrl_cfg.reacq_dwell || prep.base.progress.next_entry == '0;
    prep.entries_used = prep.base.progress.next_entry >= ctrl_cfg.reacq_len;
    prep.carr_start = prep.base.good.carr + 32'(signed'(ctrl_cfg.pattern[entry].offset));
    prep.carr_hold = prep.base.good.carr + 32'(signed'(ctrl_cfg.pattern[held_entry].offset));
    prep.step_start = ctrl_cfg.pattern[entry].step;
    prep.bump_thresh = ctrl_cfg.bump_thresh;
    prep.ovl_errors = ctrl_cfg.ovl_errors;

    // Fall back to the code period when the track period is not a multiple of it
    if (Multiples[chan_cfg_q.track_ms][in_q.tlp.info.code_ms]) begin
      prep.track_ms = chan_cfg_q.track_ms;
    end else begin
      prep.track_ms = DumpMsWidth'(in_q.tlp.info.code_ms);
    end

    // Start from the TLP's words
    prep.base_update = '0;
    prep.base_update.channel = in_q.tlp.channel;
    prep.base_update.apply = in_q.tlp.sample[ApplyWidth-1:0] + ApplyWidth'(CG_CFG.update_delay);
    prep.base_update.cmd_seq = in_q.tlp.cmd_seq;
    prep.base_update.carr_freq = in_q.tlp.carr_freq;
    prep.base_update.code_freq = in_q.tlp.code_freq;
    prep.base_update.carr_step = in_q.tlp.carr_step;
    prep.base_update.lock = in_q.lock;
    prep.base_update.cn0 = in_q.cn0;
  end

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      prep_q        <= prep;
      square_ve_i_q <= SquareWidth'(in_q.tlp.info.ve_i * in_q.tlp.info.ve_i);
      square_ve_q_q <= SquareWidth'(in_q.tlp.info.ve_q * in_q.tlp.info.ve_q);
      square_p_i_q  <= SquareWidth'(in_q.tlp.info.p_i * in_q.tlp.info.p_i);
      square_p_q_q  <= SquareWidth'(in_q.tlp.info.p_q * in_q.tlp.info.p_q);
      square_vl_i_q <= SquareWidth'(in_q.tlp.info.vl_i * in_q.tlp.info.vl_i);
      square_vl_q_q <= SquareWidth'(in_q.tlp.info.vl_q * in_q.tlp.info.vl_q);
    end
  end

  // Add the tap powers
  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      power_early_q  <= PowerWidth'(square_ve_i_q) + PowerWidth'(square_ve_q_q);
      power_prompt_q <= PowerWidth'(square_p_i_q) + PowerWidth'(square_p_q_q);
      power_late_q   <= PowerWidth'(square_vl_i_q) + PowerWidth'(square_vl_q_q);
    end
  end

  // Compare the edge taps with the prompt
  always_ff @(posedge clk) begin
    if (stage_q[3]) begin
      early_wins_q <= power_early_q > power_prompt_q && power_early_q > power_late_q;
      late_wins_q  <= power_late_q > power_prompt_q && power_late_q > power_early_q;
    end
  end

  // Step the bump-jump counters
  always_comb begin
    logic [CountWidth-1:0] early;
    logic [CountWidth-1:0] late;

    early = prep_q.base.counters.early;
    late = prep_q.base.counters.late;
    bump.early = early == '0 ? '0 : early - 1'b1;
    bump.late = late == '0 ? '0 : late - 1'b1;
    if (early_wins_q) begin
      bump.early = count_up(early);
    end
    if (late_wins_q) begin
      bump.late = count_up(late);
    end
    bump.jump_early = prep_q.bump_thresh != '0 && bump.early >= prep_q.bump_thresh;
    bump.jump_late = prep_q.bump_thresh != '0 && bump.late >= prep_q.bump_thresh &&
        !bump.jump_early;
  end

  always_ff @(posedge clk) begin
    if (stage_q[4]) begin
      bump_q <= bump;
    end
  end

  // Match the overlay
  cg_ctrl_overlay u_overlay (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (stage_q[2]),
      .confirm_i(!prep_q.search),
      .signs_i  (prep_q.collect_next.signs),
      .bits_i   (prep_q.collect_next.bits),
      .periods_i(prep_q.periods),
      .agree_i  (prep_q.agree_next),
      .valid_o  (overlay_valid),
      .winner_o (winner)
  );

  // Apply the rules of the channel's state

  always_comb begin
    logic enter_reacq;
    logic start_entry;

    next_record = prep_q.base;
    next_update = prep_q.base_update;
    next_state  = prep_q.state;
    enter_reacq = 1'b0;
    start_entry = 1'b0;

    unique case (prep_q.state)
      CH_PULL_IN: begin
        next_record.counters.pull_count = prep_q.pull_next;
        next_record.counters.qual = prep_q.qual_next;
        if (prep_q.pull_ready) begin
          next_state = CH_OVERLAY;
        end else if (prep_q.pull_expired) begin
          enter_reacq = 1'b1;
        end
      end

      CH_OVERLAY: begin
        next_record.counters.pull_count = prep_q.pull_next;
        if (prep_q.overlay_used) begin
          next_record.collect = prep_q.collect_next;
          next_record.counters.ovl_count = prep_q.count_next;
          next_record.counters.ovl_agree = prep_q.agree_next;
          if (prep_q.overlay_done) begin
            next_record.progress.decision.rotation = winner.rotation;
            next_record.progress.decision.inverted = winner.inverted;
            next_record.progress.decision.errors   = winner.errors;
            next_record.progress.decision.periods  = prep_q.periods;
            if (winner.errors <= CountWidth'(prep_q.ovl_errors)) begin
              next_state = CH_LOCK;
              next_record.progress.decision.outcome = OUTCOME_SUCCESS;
              next_record.progress.lock_entries = count_up(prep_q.base.progress.lock_entries);
              next_update.overlay_step = OverlayIndexWidth'(winner.rotation);
              if (winner.inverted) begin
                next_update.carr_step = prep_q.base_update.carr_step ^ HalfCycle;
              end
            end else begin
              next_state = CH_PULL_IN;
              next_record.progress.decision.outcome = OUTCOME_FAILURE;
              next_record.progress.ovl_fails = count_up(prep_q.base.progress.ovl_fails);
            end
          end
        end
      end

      CH_LOCK: begin
        next_record.counters.loss = prep_q.loss_next;
        if (prep_q.loss_trip) begin
          enter_reacq = 1'b1;
        end else begin
          next_record.counters.early = bump_q.early;
          next_record.counters.late  = bump_q.late;
          if (bump_q.jump_early) begin
            next_update.code_step = in_q.tlp.info.off_ve;
            next_record.counters.early = '0;
            next_record.counters.late = '0;
            next_record.progress.early_jumps = count_up(prep_q.base.progress.early_jumps);
          end else if (bump_q.jump_late) begin
            next_update.code_step = in_q.tlp.info.off_vl;
            next_record.counters.early = '0;
            next_record.counters.late = '0;
            next_record.progress.late_jumps = count_up(prep_q.base.progress.late_jumps);
          end
        end
      end

      CH_REACQ: begin
        if (prep_q.recovered) begin
          next_state = CH_PULL_IN;
          next_record.progress.recoveries = count_up(prep_q.base.progress.recoveries);
        end else begin
          next_record.progress.dwell = prep_q.dwell_next;
          if (prep_q.entry_due) begin
            start_entry = 1'b1;
          end else begin
            next_update.carr_freq = prep_q.carr_hold;
            next_update.code_freq = prep_q.base.good.code;
            next_update.carr_step = '0;
          end
        end
      end

      default: ;
    endcase

    // Enter reacquisition and start a pattern entry
    if (enter_reacq) begin
      next_record.progress.reacq_entries = count_up(prep_q.base.progress.reacq_entries);
      start_entry = 1'b1;
    end
    if (start_entry) begin
      next_update.code_freq = prep_q.base.good.code;
      next_update.carr_step = '0;
      if (prep_q.entries_used) begin
        next_state = CH_LOST;
        next_update.carr_freq = prep_q.base.good.carr;
      end else begin
        next_state = CH_REACQ;
        next_record.progress.dwell = '0;
        next_record.progress.next_entry = prep_q.base.progress.next_entry + 1'b1;
        next_update.code_step = prep_q.step_start;
        next_update.carr_freq = prep_q.carr_start;
      end
    end

    // Clear the counters of the state that was left
    if (next_state != prep_q.state) begin
      next_record.counters.qual = '0;
      next_record.counters.loss = '0;
      next_record.counters.early = '0;
      next_record.counters.late = '0;
      next_record.counters.ovl_count = '0;
      next_record.counters.ovl_agree = '0;
      next_record.collect = '0;
      if (!(prep_q.state == CH_PULL_IN && next_state == CH_OVERLAY) &&
          !(prep_q.state == CH_OVERLAY && next_state == CH_PULL_IN)) begin
        next_record.counters.pull_count = '0;
      end
      if (next_state == CH_LOCK) begin
        next_record.progress.next_entry = '0;
      end
    end

    // Stage the next integration
    next_record.progress.last_state = next_state;
    next_update.state = next_state;
    unique case (next_state)
      CH_OVERLAY: begin
        next_update.dump_ms = DumpMsWidth'(in_q.tlp.info.code_ms);
        next_update.overlay_wipe = 1'b0;
      end
      CH_LOCK: begin
        next_update.dump_ms = prep_q.track_ms;
        next_update.overlay_wipe = 1'b1;
      end
      default: begin
        next_update.dump_ms = DumpMsWidth'(1);
        next_update.overlay_wipe = 1'b0;
      end
    endcase
  end

  // Write the record back
  // The RAM has no write mask, so an unprocessed result writes the record it read with only
  // the lock fields replaced.
  always_comb begin
    if (clearing_q) begin
      ram_wdata = '0;
    end else if (prep_q.processed) begin
      ram_wdata = next_record;
    end else begin
      ram_wdata = record_q;
      ram_wdata.lock_status = next_record.lock_status;
    end
  end

  // Hold the update until the engine takes it
  assign handoff = update_valid_o && update_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_change_q <= 1'b0;
      out_lost_q   <= 1'b0;
    end else if (write_back && prep_q.processed) begin
      out_valid_q  <= 1'b1;
      out_change_q <= next_state != prep_q.state;
      out_lost_q   <= next_state == CH_LOST;
    end else if (handoff) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_back && prep_q.processed) begin
      out_q <= next_update;
    end
  end

  assign update_o = out_q;
  assign update_valid_o = out_valid_q;
  assign state_change_evt_o = handoff && out_change_q;
  assign lost_evt_o = handoff && out_lost_q;

  // Serve the registers

  cg_ctrl_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .lock_cfg_o     (lock_cfg_o),
      .ctrl_cfg_o     (ctrl_cfg),
      .chan_cfg_o     (chan_cfg),
      .read_channel_o (read_channel),
      .read_fetch_o   (read_fetch),
      .read_grant_i   (!clearing_q && !take && !write_back),
      .read_record_i  (ram_rdata),
      .event_valid_i  (handoff),
      .event_channel_i(out_q.channel),
      .event_change_i (out_change_q),
      .event_lost_i   (out_lost_q)
  );

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold both streams until they are taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   lock_valid_i && !lock_ready_o |=> lock_valid_i && $stable(
      lock_i
  ))
  else $error("chan_ctrl: result changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid_o && !update_ready_i |=> update_valid_o && $stable(
      update_o
  ))
  else $error("chan_ctrl: update changed before it was taken");

  // Read the RAM only while no write holds the port
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(write_back && (take || read_fetch)) && !(take && read_fetch))
  else $error("chan_ctrl: record RAM port used twice");

  // Take one result at a time
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy && !out_valid_q)
  else $error("chan_ctrl: result taken during a pass");

  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> lock_i.tlp.channel < ChannelWidth'(NumChannels))
  else $error("chan_ctrl: result for channel %0d", lock_i.tlp.channel);

  // Issue exactly one update for every processed result
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_back && prep_q.processed |=> update_valid_o)
  else $error("chan_ctrl: processed result gave no update");

  assert property (@(posedge clk) disable iff (!rst_n) update_valid_o && !$past(
      update_valid_o
  ) |-> $past(
      write_back && prep_q.processed
  ))
  else $error("chan_ctrl: update without a processed result");

  assert property (@(posedge clk) disable iff (!rst_n) write_back |-> overlay_valid)
  else $error("chan_ctrl: overlay winner not ready at the decision");

  // Keep the update fields in their ranges
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid_o |-> update_o.state >= CH_PULL_IN && update_o.state <= CH_LOST)
  else $error("chan_ctrl: update with state %0d", update_o.state);

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid_o && update_o.overlay_step != '0 |->
                   update_o.state == CH_LOCK && update_o.overlay_wipe)
  else $error("chan_ctrl: overlay step outside the entry to lock");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid_o |-> update_o.dump_ms >= DumpMsWidth'(1) &&
                   update_o.dump_ms <= DumpMsWidth'(CG_CFG.max_dump_ms))
  else $error("chan_ctrl: update with dump period %0d", update_o.dump_ms);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
