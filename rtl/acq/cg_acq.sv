// Acquisition engine

module cg_acq #(
    parameter  type         reg_req_t   = cg_pkg::cg_reg_req_t,
    parameter  type         reg_rsp_t   = cg_pkg::cg_reg_rsp_t,
    parameter  type         acq_req_t   = cg_pkg::cg_acq_rd_req_t,
    parameter  type         acq_rsp_t   = cg_pkg::cg_acq_rd_rsp_t,
    localparam int unsigned EngineWidth = cg_pkg::EngineWidth
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  reg_req_t                              reg_req_i,
    output reg_rsp_t                              reg_rsp_o,
    input  cg_pkg::cg_fe_tap_t                    tap_i,
    // Waive the strobe fields that the lead check does not use.
    // verilator lint_off UNUSEDSIGNAL
    input  cg_pkg::cg_strobe_t                    strobe_i,
    // verilator lint_on UNUSEDSIGNAL
    output acq_req_t                              rd_req_o,
    output logic                [EngineWidth-1:0] rd_engine_o,
    input  acq_rsp_t                              rd_rsp_i,
    output logic                                  done_evt_o,
    output logic                                  record_valid_o,
    input  logic                                  record_ready_i,
    output cg_acq_pkg::record_t                   record_o
);

  import cg_acq_pkg::*;

  localparam int unsigned SampleWidth = cg_pkg::SampleWidth;
  localparam int unsigned LengthWidth = SnapIndexWidth + 1;
  localparam int unsigned QuarterWidth = LengthWidth - 2;
  localparam logic [LengthWidth-1:0] SnapMax = LengthWidth'(130944);
  localparam logic [SampleWidth-1:0] GroupDelay = SampleWidth'(DecimHalf);
  localparam int unsigned MaxChannel = cg_pkg::NumChannels - 1;
  localparam int unsigned RegOffsetWidth = 8;

  typedef enum logic [2:0] {
    CheckIdle,
    CheckPeriod,
    CheckPlace,
    CheckSlot,
    CheckSpan,
    CheckLength,
    CheckAnswer
  } check_state_e;

  // Settings registers
  logic                               capture_q;
  logic                               record_q;
  logic                               record_search_q;
  logic         [                5:0] channel_q;
  logic         [                3:0] period_q;
  logic         [                3:0] coherent_q;
  logic         [                4:0] blocks_q;
  logic         [               31:0] doppler_q;
  logic         [      CfarWidth-1:0] cfar_q;
  logic         [DecimScaleWidth-1:0] scale_q;
  logic         [cg_pkg::MaskLen-1:0] blank_q;
  logic         [   QuarterWidth-1:0] length_q;
  logic         [    SampleWidth-1:0] capture_start_q;

  // Status and result registers
  logic                               busy_q;
  logic                               capturing_q;
  logic                               searching_q;
  logic                               done_q;
  logic                               held_q;
  logic                               snap_gap_q;
  logic         [    SampleWidth-1:0] snap_date_q;
  logic         [    LengthWidth-1:0] snap_length_q;
  result_t                            result_q;
  logic                               result_gap_q;
  logic                               record_valid_q;
  logic                               done_evt_q;

  // Last strobe from the timebase
  logic                               strobe_seen_q;
  logic         [    SampleWidth-1:0] strobe_q;

  // Register access
  logic                               ready_q;
  logic                               error_q;
  logic         [               31:0] rdata_q;
  logic                               access;
  logic                               write;
  logic         [ RegOffsetWidth-1:0] offset;
  logic                               start_write;

  // Start check
  check_state_e                       check_state_q;
  logic         [                3:0] per_period;
  logic         [                3:0] per_period_q;
  logic         [                4:0] last_block;
  logic         [                4:0] period_index;
  logic         [                4:0] period_index_q;
  logic         [                3:0] slot_q;
  logic         [                8:0] span_base_q;
  logic         [                8:0] span_q;
  logic                               accept_q;
  logic         [    LengthWidth-1:0] length;
  logic         [                8:0] windows;
  logic         [    LengthWidth+1:0] needed;
  logic signed  [      SampleWidth:0] lead;
  logic signed  [      SampleWidth:0] last_strobe;
  logic signed  [      SampleWidth:0] strobe_at_start_q;
  logic                               accept;

  // Capture and search
  logic                               capture_arm;
  logic                               search_start;
  search_cfg_t                        search_cfg;
  logic                               decim_busy;
  logic                               decim_gap;
  logic                               decim_valid;
  logic signed  [ SnapSampleBits-1:0] decim_i;
  logic signed  [ SnapSampleBits-1:0] decim_q;
  logic         [    LengthWidth-1:0] written;
  logic                               snap_read;
  logic         [   SnapRowWidth-1:0] snap_row;
  logic         [  SnapWordWidth-1:0] snap_data;
  logic                               search_busy;
  logic                               search_done;
  result_t                            search_result;

  assign access = reg_req_i.valid && !ready_q;
  assign write = reg_req_i.write;
  assign offset = reg_req_i.addr[RegOffsetWidth-1:0];
  assign start_write = access && write && offset == 8'h04 && reg_req_i.wdata[0];

  // Track the last strobe for the capture lead
  // The tap of a sample leaves the front end a few cycles before its strobe, so the lead
  // is counted from the timebase strobe as the start check defines it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_seen_q <= 1'b0;
      strobe_q      <= '0;
    end else if (strobe_i.valid) begin
      strobe_seen_q <= 1'b1;
      strobe_q      <= strobe_i.index;
    end
  end

  // Divide by comparison with every multiple
  // K, M and N are small, so floor(K / M) and the period of the last block come from
  // threshold counts and the check takes the same few cycles for every setting.
  assign last_block = blocks_q - 5'd1;

  always_comb begin
    per_period = '0;
    for (int j = 1; j <= 10; j++) begin
      if (8'(period_q) >= 8'(j) * 8'(coherent_q)) per_period = per_period + 4'd1;
    end
  end

  always_comb begin
    period_index = '0;
    for (int i = 1; i <= 30; i++) begin
      if (9'(last_block) >= 9'(i) * 9'(per_period_q)) period_index = period_index + 5'd1;
    end
  end

  // Check a start over a fixed number of cycles
  assign length = capture_q ? {length_q, 2'b00} : snap_length_q;
  assign windows = span_q + 9'(period_q) - 9'd2;
  assign needed = (LengthWidth + 2)'(windows) * (LengthWidth + 2)'(SamplesPerMs) +
      (LengthWidth + 2)'(FftPoints);
  assign last_strobe = strobe_at_start_q;
  assign lead = $signed({1'b0, capture_start_q}) - last_strobe;

  always_comb begin
    accept = 1'b1;
    if (busy_q) accept = 1'b0;
    if (span_q + 9'd1 > 9'(SignalBanks)) accept = 1'b0;
    if ((LengthWidth + 2)'(length) < needed) accept = 1'b0;
    if (!capture_q && !held_q) accept = 1'b0;
    if (capture_q && length_q == '0) accept = 1'b0;
    if (capture_q && (lead < 65'sd64 || lead > 65'sd2147483647)) accept = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q     <= CheckIdle;
      per_period_q      <= '0;
      period_index_q    <= '0;
      slot_q            <= '0;
      span_base_q       <= '0;
      span_q            <= '0;
      accept_q          <= 1'b0;
      strobe_at_start_q <= '0;
    end else begin
      unique case (check_state_q)
        CheckIdle: begin
          if (start_write) begin
            accept_q <= 1'b0;
            strobe_at_start_q <= strobe_seen_q ? {1'b0, strobe_q} : '1;
            if (busy_q || channel_q > 6'(MaxChannel) || period_q == '0 || period_q > 4'd10 ||
                coherent_q == '0 || coherent_q > period_q || blocks_q == '0) begin
              check_state_q <= CheckAnswer;
            end else begin
              check_state_q <= CheckPeriod;
            end
          end
        end

        // Blocks per code period
        CheckPeriod: begin
          per_period_q  <= per_period;
          check_state_q <= CheckPlace;
        end

        // Place the last block
        CheckPlace: begin
          period_index_q <= period_index;
          check_state_q  <= CheckSlot;
        end

        CheckSlot: begin
          slot_q        <= 4'(last_block - 5'(period_index_q * per_period_q));
          span_base_q   <= 9'(period_index_q * period_q);
          check_state_q <= CheckSpan;
        end

        CheckSpan: begin
          span_q        <= span_base_q + 9'(slot_q * coherent_q) + 9'(coherent_q);
          check_state_q <= CheckLength;
        end

        CheckLength: begin
          accept_q      <= accept;
          check_state_q <= CheckAnswer;
        end

        CheckAnswer: check_state_q <= CheckIdle;

        default: check_state_q <= CheckIdle;
      endcase
    end
  end

  assign capture_arm = check_state_q == CheckAnswer && accept_q && capture_q;

  // Answer every access one cycle after valid, a start once it is checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      if (check_state_q == CheckAnswer) begin
        ready_q <= 1'b1;
        error_q <= !accept_q;
      end else if (access && !start_write && check_state_q == CheckIdle) begin
        ready_q <= 1'b1;
        rdata_q <= '0;
        if (reg_req_i.addr[1:0] != 2'b00) begin
          error_q <= 1'b1;
        end else begin
          unique casez (offset)
            8'h00: rdata_q <= {30'd0, record_q, capture_q};
            8'h04: rdata_q <= '0;
            8'h08: rdata_q <= {11'd0, blocks_q, coherent_q, period_q, 2'd0, channel_q};
            8'h0C: rdata_q <= doppler_q;
            8'h10: rdata_q <= 32'(cfar_q);
            8'h14: rdata_q <= 32'(scale_q);
            8'h18: rdata_q <= 32'({length_q, 2'b00});
            8'h1C: rdata_q <= capture_start_q[31:0];
            8'h20: rdata_q <= capture_start_q[63:32];
            8'h24:
            rdata_q <= {
              20'd0,
              result_gap_q,
              result_q.detected,
              1'b0,
              result_q.valid,
              held_q,
              done_q,
              capturing_q,
              busy_q
            };
            8'h28: rdata_q <= snap_date_q[31:0];
            8'h2C: rdata_q <= snap_date_q[63:32];
            8'h30: rdata_q <= 32'(snap_length_q);
            8'h34: rdata_q <= 32'(result_q.exponent);
            8'h38: rdata_q <= result_q.noise[31:0];
            8'h3C: rdata_q <= 32'(result_q.noise[NoiseWidth-1:32]);
            8'h40, 8'h50, 8'h60: rdata_q <= result_q.peak[offset[5:4]].value;
            8'h44, 8'h54, 8'h64:
            rdata_q <= {
              2'd0, 14'(result_q.peak[offset[5:4]].phase >> 2), result_q.peak[offset[5:4]].phase
            };
            8'h70: rdata_q <= blank_q[31:0];
            8'h74: rdata_q <= 32'(blank_q[cg_pkg::MaskLen-1:32]);
            8'h48, 8'h58, 8'h68:
            rdata_q <= {
              22'd0,
              result_q.detected[offset[5:4]],
              result_q.valid[offset[5:4]],
              8'(result_q.peak[offset[5:4]].bin)
            };
            default: error_q <= 1'b1;
          endcase
        end
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_q;
    reg_rsp_o.rdata = rdata_q;
  end

  // Settings writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q       <= 1'b0;
      record_q        <= 1'b0;
      channel_q       <= '0;
      period_q        <= 4'd4;
      coherent_q      <= 4'd4;
      blocks_q        <= 5'd1;
      doppler_q       <= '0;
      cfar_q          <= CfarWidth'(CfarReset);
      scale_q         <= DecimScaleWidth'(128);
      blank_q         <= '0;
      length_q        <= QuarterWidth'(SnapMax >> 2);
      capture_start_q <= '0;
    end else if (access && write && check_state_q == CheckIdle && reg_req_i.addr[1:0] == 2'b00) begin
      unique case (offset)
        8'h00:   {record_q, capture_q} <= reg_req_i.wdata[1:0];
        8'h08: begin
          channel_q  <= reg_req_i.wdata[5:0];
          period_q   <= reg_req_i.wdata[11:8];
          coherent_q <= reg_req_i.wdata[15:12];
          blocks_q   <= reg_req_i.wdata[20:16];
        end
        8'h0C:   doppler_q <= reg_req_i.wdata;
        8'h10:   cfar_q <= reg_req_i.wdata[CfarWidth-1:0];
        8'h14:   scale_q <= reg_req_i.wdata[DecimScaleWidth-1:0];
        8'h18: begin
          length_q <= reg_req_i.wdata[31:18] != '0 ||
              reg_req_i.wdata[17:2] > 16'(SnapMax >> 2) ? QuarterWidth'(SnapMax >> 2) :
              reg_req_i.wdata[17:2];
        end
        8'h70:   blank_q[31:0] <= reg_req_i.wdata;
        8'h74:   blank_q[cg_pkg::MaskLen-1:32] <= reg_req_i.wdata[cg_pkg::MaskLen-33:0];
        8'h1C:   capture_start_q[31:0] <= reg_req_i.wdata;
        8'h20:   capture_start_q[63:32] <= reg_req_i.wdata;
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Take a preloaded snapshot on the next edge
  // The hold task only counts requests, so the status flops keep a single driver.
  int unsigned                   preload_requests;
  int unsigned                   preload_taken_q;
  logic        [SampleWidth-1:0] preload_date;
  logic        [LengthWidth-1:0] preload_length;
  logic                          preload_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_taken_q <= preload_requests;
    end else begin
      preload_taken_q <= preload_requests;
    end
  end

  assign preload_hold = preload_requests != preload_taken_q;
`endif

  // Run the accepted operation and keep its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      capturing_q     <= 1'b0;
      searching_q     <= 1'b0;
      done_q          <= 1'b0;
      held_q          <= 1'b0;
      snap_gap_q      <= 1'b0;
      snap_date_q     <= '0;
      snap_length_q   <= '0;
      result_q        <= '0;
      result_gap_q    <= 1'b0;
      record_valid_q  <= 1'b0;
      done_evt_q      <= 1'b0;
      search_cfg      <= '0;
      record_search_q <= 1'b0;
    end else begin
      done_evt_q <= 1'b0;

      if (check_state_q == CheckAnswer && accept_q) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        record_search_q <= record_q;
        search_cfg <= '{
            channel: channel_q,
            period: period_q,
            coherent: coherent_q,
            blocks: blocks_q,
            per_period: per_period_q,
            span: 5'(span_q),
            doppler: doppler_q,
            cfar: cfar_q,
            blank: blank_q
        };
        if (capture_q) begin
          capturing_q   <= 1'b1;
          held_q        <= 1'b0;
          snap_gap_q    <= 1'b0;
          snap_date_q   <= capture_start_q - GroupDelay;
          snap_length_q <= {length_q, 2'b00};
        end else begin
          searching_q <= 1'b1;
        end
      end

      // Search the snapshot once its last sample is written
      if (capturing_q && written == snap_length_q && !decim_busy) begin
        capturing_q <= 1'b0;
        held_q      <= 1'b1;
        snap_gap_q  <= decim_gap;
        searching_q <= 1'b1;
      end

      if (search_done) begin
        searching_q  <= 1'b0;
        done_q       <= 1'b1;
        done_evt_q   <= 1'b1;
        result_q     <= search_result;
        result_gap_q <= snap_gap_q;
        if (record_search_q) begin
          record_valid_q <= 1'b1;
        end else begin
          busy_q <= 1'b0;
        end
      end

      if (record_valid_q && record_ready_i) begin
        record_valid_q <= 1'b0;
        busy_q         <= 1'b0;
      end

`ifndef SYNTHESIS
      if (preload_hold && !busy_q) begin
        held_q        <= 1'b1;
        snap_gap_q    <= 1'b0;
        snap_date_q   <= preload_date;
        snap_length_q <= preload_length;
      end
`endif
    end
  end

  // Start the search one cycle after the snapshot is there
  logic searching_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching_d_q <= 1'b0;
    end else begin
      searching_d_q <= searching_q;
    end
  end

  assign search_start = searching_q && !searching_d_q;

  cg_acq_decim u_decim (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (tap_i.valid),
      .in_index_i (tap_i.index),
      .in_i_i     (tap_i.i),
      .in_q_i     (tap_i.q),
      .arm_i      (capture_arm),
      .start_i    (capture_start_q),
      .length_i   ({length_q, 2'b00}),
      .scale_i    (scale_q),
      .busy_o     (decim_busy),
      .gap_o      (decim_gap),
      .out_valid_o(decim_valid),
      .out_i_o    (decim_i),
      .out_q_o    (decim_q)
  );

  cg_acq_snap u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (capture_arm),
      .sample_valid_i(decim_valid),
      .sample_i_i    (decim_i),
      .sample_q_i    (decim_q),
      .written_o     (written),
      .read_i        (snap_read),
      .read_row_i    (snap_row),
      .read_data_o   (snap_data)
  );

  cg_acq_search #(
      .acq_req_t(acq_req_t),
      .acq_rsp_t(acq_rsp_t)
  ) u_search (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (search_start),
      .cfg_i      (search_cfg),
      .busy_o     (search_busy),
      .done_o     (search_done),
      .result_o   (search_result),
      .snap_read_o(snap_read),
      .snap_row_o (snap_row),
      .snap_data_i(snap_data),
      .rd_req_o   (rd_req_o),
      .rd_engine_o(rd_engine_o),
      .rd_rsp_i   (rd_rsp_i)
  );

  assign done_evt_o = done_evt_q;
  assign record_valid_o = record_valid_q;
  assign record_o = '{
          channel: search_cfg.channel,
          period: search_cfg.period,
          coherent: search_cfg.coherent,
          blocks: search_cfg.blocks,
          date: snap_date_q,
          doppler: search_cfg.doppler,
          cfar: search_cfg.cfar,
          gap: result_gap_q,
          result: result_q
      };

`ifndef SYNTHESIS
  // Testbench preload of the snapshot
  task automatic preload_snapshot_row(input logic [SnapRowWidth-1:0] row,
                                      input logic [SnapWordWidth-1:0] word);
    u_snap.preload_row(row, word);
  endtask

  task automatic hold_preloaded_snapshot(input logic [SampleWidth-1:0] snapshot_date,
                                         input logic [LengthWidth-1:0] snapshot_length);
    preload_date   = snapshot_date;
    preload_length = snapshot_length;
    preload_requests++;
  endtask

  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // A search is only started when the engine is idle
  assert property (@(posedge clk) disable iff (!rst_n) search_start |-> !search_busy)
  else $error("cg_acq: search started while one runs");

  // Hold the record until the writer takes it
  assert property (@(posedge clk) disable iff (!rst_n) record_valid_o && !record_ready_i |=>
                   record_valid_o && $stable(
      record_o
  ))
  else $error("cg_acq: record changed before it was taken");

  // Change the gap flag of the result only with a result
  assert property (@(posedge clk) disable iff (!rst_n) !search_done |=> $stable(result_gap_q))
  else $error("cg_acq: gap flag changed without a result");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
