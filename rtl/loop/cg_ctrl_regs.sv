// Channel controller registers

module cg_ctrl_regs
  import cg_pkg::*;
  import cg_ctrl_pkg::*;
#(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output cg_lock_cfg_t                    lock_cfg_o,
    output ctrl_cfg_t                       ctrl_cfg_o,
    output chan_cfg_t    [ NumChannels-1:0] chan_cfg_o,
    output logic         [ChannelWidth-1:0] read_channel_o,
    output logic                            read_fetch_o,
    input  logic                            read_grant_i,
    input  record_t                         read_record_i,
    input  logic                            event_valid_i,
    input  logic         [ChannelWidth-1:0] event_channel_i,
    input  logic                            event_change_i,
    input  logic                            event_lost_i
);

  localparam logic [11:0] CommonBlock = 12'h004;
  localparam logic [5:0] ChannelBlock = 6'b010000;

  // Common offsets
  localparam logic [7:0] OffLockCfg = 8'h00;
  localparam logic [7:0] OffPliThresh = 8'h04;
  localparam logic [7:0] OffPullCfg = 8'h08;
  localparam logic [7:0] OffOverlayCfg = 8'h0C;
  localparam logic [7:0] OffTrackCfg = 8'h10;
  localparam logic [7:0] OffReacqCfg = 8'h14;
  localparam logic [7:0] OffChangeLo = 8'h20;
  localparam logic [7:0] OffChangeHi = 8'h24;
  localparam logic [7:0] OffLostLo = 8'h28;
  localparam logic [7:0] OffLostHi = 8'h2C;
  localparam logic [7:0] OffPatternFirst = 8'h40;
  localparam logic [7:0] OffPatternLast = 8'h5C;

  // Channel offsets
  localparam logic [7:0] OffCtrlCfg = 8'h00;
  localparam logic [7:0] OffCtrlState = 8'h10;
  localparam logic [7:0] OffLockStatus = 8'h14;
  localparam logic [7:0] OffCounts = 8'h18;
  localparam logic [7:0] OffBump = 8'h1C;
  localparam logic [7:0] OffOverlayStatus = 8'h20;
  localparam logic [7:0] OffCollect = 8'h24;
  localparam logic [7:0] OffSigns = 8'h28;
  localparam logic [7:0] OffBits = 8'h2C;
  localparam logic [7:0] OffReacqStatus = 8'h30;
  localparam logic [7:0] OffEntries = 8'h34;
  localparam logic [7:0] OffGoodCarr = 8'h38;
  localparam logic [7:0] OffGoodCode = 8'h3C;

  localparam int HiChannels = NumChannels - 32;

  // Common lock estimator settings
  typedef struct packed {
    logic [Cn0MsWidth-1:0] cn0_ms;
    logic [3:0] pli_shift;
    logic signed [15:0] pli_thresh;
    logic [Cn0Width-1:0] cn0_thresh;
  } lock_common_t;

  // Reset values
  localparam lock_common_t LockCfgReset = '{
      cn0_ms: 8'd20,
      pli_shift: 4'd4,
      pli_thresh: 16'sh4000,
      cn0_thresh: 8'd30
  };
  localparam logic [CountWidth-1:0] PullQualReset = 8'd50;
  localparam logic [PullWidth-1:0] PullTimeoutReset = 16'd2000;
  localparam logic [CountWidth-1:0] OvlConfirmReset = 8'd8;
  localparam logic [4:0] OvlErrorsReset = 5'd2;
  localparam logic [CountWidth-1:0] LossMsReset = 8'd40;
  localparam logic [CountWidth-1:0] BumpThreshReset = 8'd8;
  localparam logic [EntryWidth-1:0] ReacqLenReset = 4'd4;
  localparam logic [CountWidth-1:0] ReacqDwellReset = 8'd50;
  localparam logic [DumpMsWidth-1:0] TrackMsReset = 5'd4;

  logic ready_q;
  logic error_q;
  logic [HostDataWidth-1:0] rdata_q;

  lock_common_t lock_cfg_q;
  ctrl_cfg_t ctrl_cfg_q;
  chan_cfg_t [NumChannels-1:0] chan_cfg_q;
  logic [NumChannels-1:0][Cn0OffsetWidth-1:0] cn0_offset_q;
  logic [NumChannels-1:0] change_q;
  logic [NumChannels-1:0] lost_q;

  logic access;
  logic fetch_q;
  logic record_read;
  logic aligned;
  logic common_hit;
  logic channel_hit;
  logic [7:0] offset;
  logic [EngineWidth-1:0] engine;
  logic [3:0] slot;
  logic [ChannelWidth-1:0] channel;
  logic [HostDataWidth-1:0] wdata;
  logic [PatternIndexWidth-1:0] pattern_index;

  logic error;
  logic [HostDataWidth-1:0] rdata;
  logic write_lock_cfg;
  logic write_pli;
  logic write_pull;
  logic write_overlay;
  logic write_track;
  logic write_reacq;
  logic write_pattern;
  logic write_chan_cfg;
  logic [NumChannels-1:0] clear_change;
  logic [NumChannels-1:0] clear_lost;
  logic [NumChannels-1:0] set_change;
  logic [NumChannels-1:0] set_lost;

  // Decode the access
  // The records sit in a RAM whose port the pass also uses. A record read fetches the row in one
  // free cycle and answers from the RAM output in the next, and it fetches again if the pass takes
  // the port in between.
  assign record_read = reg_req_i.valid && !reg_req_i.write && channel_hit && offset != OffCtrlCfg;
  assign read_fetch_o = record_read && !ready_q && read_grant_i && !fetch_q;
  assign access = reg_req_i.valid && !ready_q && read_grant_i && (!record_read || fetch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= read_fetch_o;
    end
  end

  assign aligned = reg_req_i.addr[1:0] == 2'b00;
  assign common_hit = reg_req_i.addr[HostAddrWidth-1:8] == CommonBlock;
  assign channel_hit = reg_req_i.addr[HostAddrWidth-1:14] == ChannelBlock &&
      reg_req_i.addr[11:8] < 4'(NumSlots);
  assign offset = reg_req_i.addr[7:0];
  assign engine = reg_req_i.addr[12+:EngineWidth];
  assign slot = reg_req_i.addr[11:8];
  assign channel = ChannelWidth'(engine * NumSlots) + ChannelWidth'(slot);
  assign wdata = reg_req_i.wdata;
  assign pattern_index = offset[2+:PatternIndexWidth];
  assign read_channel_o = channel;

  // Answer reads and check writes
  always_comb begin
    error = 1'b0;
    rdata = '0;
    write_lock_cfg = 1'b0;
    write_pli = 1'b0;
    write_pull = 1'b0;
    write_overlay = 1'b0;
    write_track = 1'b0;
    write_reacq = 1'b0;
    write_pattern = 1'b0;
    write_chan_cfg = 1'b0;
    clear_change = '0;
    clear_lost = '0;

    if (!aligned || !(common_hit || channel_hit)) begin
      error = 1'b1;
    end else if (common_hit) begin
      unique case (offset) inside
        OffLockCfg: begin
          rdata = {8'd0, lock_cfg_q.cn0_thresh, 4'd0, lock_cfg_q.pli_shift, lock_cfg_q.cn0_ms};
          error = reg_req_i.write && (wdata[7:0] == '0 || wdata[7:0] > ctrl_cfg_q.reacq_dwell);
          write_lock_cfg = reg_req_i.write && !error;
        end
        OffPliThresh: begin
          rdata = {16'd0, lock_cfg_q.pli_thresh};
          write_pli = reg_req_i.write;
        end
        OffPullCfg: begin
          rdata = {ctrl_cfg_q.pull_timeout, 8'd0, ctrl_cfg_q.pull_qual};
          write_pull = reg_req_i.write;
        end
        OffOverlayCfg: begin
          rdata = {19'd0, ctrl_cfg_q.ovl_errors, ctrl_cfg_q.ovl_confirm};
          write_overlay = reg_req_i.write;
        end
        OffTrackCfg: begin
          rdata = {16'd0, ctrl_cfg_q.bump_thresh, ctrl_cfg_q.loss_ms};
          write_track = reg_req_i.write;
        end
        OffReacqCfg: begin
          rdata = {16'd0, ctrl_cfg_q.reacq_dwell, 4'd0, ctrl_cfg_q.reacq_len};
          error = reg_req_i.write &&
              (wdata[3:0] > 4'(PatternEntries) || wdata[15:8] < lock_cfg_q.cn0_ms);
          write_reacq = reg_req_i.write && !error;
        end
        OffChangeLo: begin
          rdata = change_q[31:0];
          clear_change[31:0] = reg_req_i.write ? wdata : '0;
        end
        OffChangeHi: begin
          rdata = 32'(change_q[NumChannels-1:32]);
          clear_change[NumChannels-1:32] = reg_req_i.write ? wdata[HiChannels-1:0] : '0;
        end
        OffLostLo: begin
          rdata = lost_q[31:0];
          clear_lost[31:0] = reg_req_i.write ? wdata : '0;
        end
        OffLostHi: begin
          rdata = 32'(lost_q[NumChannels-1:32]);
          clear_lost[NumChannels-1:32] = reg_req_i.write ? wdata[HiChannels-1:0] : '0;
        end
        [OffPatternFirst : OffPatternLast]: begin
          rdata = ctrl_cfg_q.pattern[pattern_index];
          write_pattern = reg_req_i.write;
        end
        default: error = 1'b1;
      endcase
    end else begin
      unique case (offset)
        OffCtrlCfg: begin
          rdata = {
            8'd0,
            cn0_offset_q[channel],
            7'd0,
            chan_cfg_q[channel].overlay_search,
            3'd0,
            chan_cfg_q[channel].track_ms
          };
          error = reg_req_i.write && (wdata[4:0] == '0 || wdata[4:0] > 5'(CG_CFG.max_dump_ms));
          write_chan_cfg = reg_req_i.write && !error;
        end
        OffCtrlState: rdata = 32'(read_record_i.progress.last_state);
        OffLockStatus: begin
          rdata = {
            read_record_i.lock_status.pli,
            read_record_i.lock_status.cn0,
            6'd0,
            read_record_i.lock_status.lock
          };
        end
        OffCounts: begin
          rdata = {
            read_record_i.counters.loss,
            read_record_i.counters.qual,
            read_record_i.counters.pull_count
          };
        end
        OffBump: begin
          rdata = {
            read_record_i.progress.late_jumps,
            read_record_i.progress.early_jumps,
            read_record_i.counters.late,
            read_record_i.counters.early
          };
        end
        OffOverlayStatus: begin
          rdata = {
            8'd0,
            read_record_i.progress.decision.periods,
            read_record_i.progress.decision.errors,
            read_record_i.progress.decision.outcome,
            read_record_i.progress.decision.inverted,
            read_record_i.progress.decision.rotation
          };
        end
        OffCollect: begin
          rdata = {16'd0, read_record_i.counters.ovl_agree, read_record_i.counters.ovl_count};
        end
        OffSigns: rdata = read_record_i.collect.signs;
        OffBits: rdata = read_record_i.collect.bits;
        OffReacqStatus: begin
          rdata = {16'd0, read_record_i.progress.dwell, 4'd0, read_record_i.progress.next_entry};
        end
        OffEntries: begin
          rdata = {
            read_record_i.progress.recoveries,
            read_record_i.progress.ovl_fails,
            read_record_i.progress.reacq_entries,
            read_record_i.progress.lock_entries
          };
        end
        OffGoodCarr: rdata = read_record_i.good.carr;
        OffGoodCode: rdata = read_record_i.good.code;
        default: error = 1'b1;
      endcase
    end

    if (error) begin
      rdata = '0;
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= access;
      if (access) begin
        error_q <= error;
        rdata_q <= reg_req_i.write ? '0 : rdata;
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = ready_q && error_q;
    reg_rsp_o.rdata = ready_q ? rdata_q : '0;
  end

  // Write the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_cfg_q              <= LockCfgReset;
      ctrl_cfg_q              <= '0;
      ctrl_cfg_q.pull_qual    <= PullQualReset;
      ctrl_cfg_q.pull_timeout <= PullTimeoutReset;
      ctrl_cfg_q.ovl_confirm  <= OvlConfirmReset;
      ctrl_cfg_q.ovl_errors   <= OvlErrorsReset;
      ctrl_cfg_q.loss_ms      <= LossMsReset;
      ctrl_cfg_q.bump_thresh  <= BumpThreshReset;
      ctrl_cfg_q.reacq_len    <= ReacqLenReset;
      ctrl_cfg_q.reacq_dwell  <= ReacqDwellReset;
      for (int index = 0; index < NumChannels; index++) begin
        chan_cfg_q[index].track_ms       <= TrackMsReset;
        chan_cfg_q[index].overlay_search <= 1'b0;
      end
      cn0_offset_q <= '0;
    end else if (access) begin
      if (write_lock_cfg) begin
        lock_cfg_q.cn0_ms     <= wdata[7:0];
        lock_cfg_q.pli_shift  <= wdata[11:8];
        lock_cfg_q.cn0_thresh <= wdata[23:16];
      end
      if (write_pli) begin
        lock_cfg_q.pli_thresh <= wdata[15:0];
      end
      if (write_pull) begin
        ctrl_cfg_q.pull_qual    <= wdata[7:0];
        ctrl_cfg_q.pull_timeout <= wdata[31:16];
      end
      if (write_overlay) begin
        ctrl_cfg_q.ovl_confirm <= wdata[7:0];
        ctrl_cfg_q.ovl_errors  <= wdata[12:8];
      end
      if (write_track) begin
        ctrl_cfg_q.loss_ms     <= wdata[7:0];
        ctrl_cfg_q.bump_thresh <= wdata[15:8];
      end
      if (write_reacq) begin
        ctrl_cfg_q.reacq_len   <= wdata[EntryWidth-1:0];
        ctrl_cfg_q.reacq_dwell <= wdata[15:8];
      end
      if (write_pattern) begin
        ctrl_cfg_q.pattern[pattern_index] <= wdata;
      end
      if (write_chan_cfg) begin
        chan_cfg_q[channel].track_ms       <= wdata[4:0];
        chan_cfg_q[channel].overlay_search <= wdata[8];
        cn0_offset_q[channel]              <= wdata[23:16];
      end
    end
  end

  always_comb begin
    lock_cfg_o.cn0_ms     = lock_cfg_q.cn0_ms;
    lock_cfg_o.pli_shift  = lock_cfg_q.pli_shift;
    lock_cfg_o.pli_thresh = lock_cfg_q.pli_thresh;
    lock_cfg_o.cn0_thresh = lock_cfg_q.cn0_thresh;
    lock_cfg_o.cn0_offset = cn0_offset_q;
  end
  assign ctrl_cfg_o = ctrl_cfg_q;
  assign chan_cfg_o = chan_cfg_q;

  // Keep the sticky channel words
  // A set from an update wins over a clear in the same cycle.
  always_comb begin
    set_change = '0;
    set_lost   = '0;
    if (event_valid_i) begin
      set_change[event_channel_i] = event_change_i;
      set_lost[event_channel_i]   = event_lost_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q <= '0;
      lost_q   <= '0;
    end else begin
      change_q <= (change_q & ~(access ? clear_change : '0)) | set_change;
      lost_q   <= (lost_q & ~(access ? clear_lost : '0)) | set_lost;
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Check the bus and the events
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> !ready_q)
  else $error("ctrl_regs: ready held for two cycles");

  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> $past(reg_req_i.valid))
  else $error("ctrl_regs: answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   event_valid_i |-> event_channel_i < ChannelWidth'(NumChannels))
  else $error("ctrl_regs: event for channel %0d", event_channel_i);

  assert property (@(posedge clk) disable iff (!rst_n) event_lost_i && event_valid_i |->
                   event_change_i)
  else $error("ctrl_regs: channel lost without a state change");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
