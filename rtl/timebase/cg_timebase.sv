// Sample counter, measurement epochs and banks

module cg_timebase #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  cg_pkg::cg_sample_t                           sample_i,
    output cg_pkg::cg_strobe_t                           strobe_o,
    input  reg_req_t                                     reg_req_i,
    output reg_rsp_t                                     reg_rsp_o,
    output logic                                         meas_bank_o,
    output logic                                         meas_full_o,
    output logic               [cg_pkg::SampleWidth-1:0] meas_sample_o,
    input  logic                                         meas_release_i,
    output logic                                         meas_release_ack_o,
    input  logic                                         meas_owned_i,
    output logic                                         meas_ready_evt_o,
    output logic                                         epoch_drop_evt_o,
    output logic                                         pps_o,
    input  logic               [  cg_pkg::NumEvents-1:0] event_i,
    output logic               [  cg_pkg::NumEvents-1:0] mark_valid_o,
    output cg_pkg::cg_mark_t   [  cg_pkg::NumEvents-1:0] mark_o,
    output logic                                         mark_evt_o
);

  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int HalfWidth = cg_pkg::SampleWidth / 2;
  localparam int SampleBits = cg_pkg::SampleBits;
  localparam int NumBanks = 2;
  localparam int OffsetWidth = 8;
  localparam int SettleCycles = 32;
  localparam int SettleWidth = $clog2(SettleCycles + 1);

  // Register offsets
  localparam logic [OffsetWidth-1:0] OffsetSampleLo = 8'h00;
  localparam logic [OffsetWidth-1:0] OffsetSampleHi = 8'h04;
  localparam logic [OffsetWidth-1:0] OffsetEpochPeriod = 8'h08;
  localparam logic [OffsetWidth-1:0] OffsetEpochNextLo = 8'h0C;
  localparam logic [OffsetWidth-1:0] OffsetEpochNextHi = 8'h10;
  localparam logic [OffsetWidth-1:0] OffsetEpochCtrl = 8'h14;
  localparam logic [OffsetWidth-1:0] OffsetMeasStatus = 8'h18;
  localparam logic [OffsetWidth-1:0] OffsetMeasRelease = 8'h1C;
  localparam logic [OffsetWidth-1:0] OffsetMeasSampleLo = 8'h20;
  localparam logic [OffsetWidth-1:0] OffsetMeasSampleHi = 8'h24;
  localparam logic [OffsetWidth-1:0] OffsetEpochDrops = 8'h28;

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [cg_pkg::SampleWidth-1:0] index_t;

  // Sample counter, split in halves
  half_t                                count_lo_q;
  half_t                                count_hi_q;
  logic                                 count_carry_q;

  // Epoch schedule
  half_t                                period_q;
  half_t                                next_lo_q;
  half_t                                next_hi_q;
  logic                                 next_carry_q;
  logic                                 enable_q;
  half_t                                next_lo_sum;
  logic                                 next_lo_carry;

  // Strobe pipeline
  logic                                 s1_valid_q;
  index_t                               s1_index_q;
  logic                                 s1_lo_eq_q;
  logic                                 s1_hi_eq_q;
  logic signed        [ SampleBits-1:0] s1_i_q;
  logic signed        [ SampleBits-1:0] s1_q_q;
  logic                                 s2_valid_q;
  cg_pkg::cg_strobe_t                   strobe_q;

  // Measurement banks
  logic               [   NumBanks-1:0] full_q;
  logic               [SettleWidth-1:0] settle_q         [NumBanks];
  logic               [   NumBanks-1:0] readable;
  logic                                 settled;
  logic                                 oldest_q;
  index_t                               bank_sample_q    [NumBanks];
  half_t                                drops_q;
  logic                                 meas_ready_evt_q;
  logic                                 epoch_drop_evt_q;
  logic                                 hit;
  logic                                 take;
  logic                                 drop;
  logic                                 fill_bank;
  logic                                 any_full;
  index_t                               oldest_sample;

  // Registers
  logic                                 busy;
  logic                                 request;
  logic                                 accept;
  logic               [OffsetWidth-1:0] offset;
  logic                                 known;
  logic                                 refused;
  logic               [  DataWidth-1:0] read_data;
  logic                                 write;
  logic                                 host_release;
  logic                                 writer_release;
  logic                                 release_bank;
  logic               [  DataWidth-1:0] marks_data;
  logic                                 marks_known;
  logic                                 ready_q;
  logic                                 error_q;
  logic               [  DataWidth-1:0] rdata_q;
  half_t                                sample_hi_q;

  // Compare and count in the strobe cycle
  // Both 64-bit operations are split into 32-bit halves, and the upper halves finish one cycle
  // later, which the ten-cycle strobe spacing allows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lo_q    <= '0;
      count_carry_q <= 1'b0;
      s1_valid_q    <= 1'b0;
      s1_index_q    <= '0;
      s1_lo_eq_q    <= 1'b0;
      s1_hi_eq_q    <= 1'b0;
      s1_i_q        <= '0;
      s1_q_q        <= '0;
    end else begin
      s1_valid_q <= sample_i.valid;
      if (sample_i.valid) begin
        count_lo_q    <= count_lo_q + half_t'(1);
        count_carry_q <= &count_lo_q;
        s1_index_q    <= {count_hi_q, count_lo_q};
        s1_lo_eq_q    <= count_lo_q == next_lo_q;
        s1_hi_eq_q    <= count_hi_q == next_hi_q;
        s1_i_q        <= sample_i.i;
        s1_q_q        <= sample_i.q;
      end
    end
  end

  // Carry into the upper counter half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hi_q <= '0;
    end else if (s1_valid_q && count_carry_q) begin
      count_hi_q <= count_hi_q + half_t'(1);
    end
  end

  // Pick a bank for the epoch
  // With no bank full, oldest_q names the bank after the last one filled.
  assign hit                          = s1_valid_q & enable_q & s1_lo_eq_q & s1_hi_eq_q;
  assign take                         = hit & ~&full_q;
  assign drop                         = hit & &full_q;
  assign fill_bank                    = full_q[oldest_q] ? ~oldest_q : oldest_q;
  assign {next_lo_carry, next_lo_sum} = {1'b0, next_lo_q} + {1'b0, period_q};

  // Issue the strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q         <= '0;
      s2_valid_q       <= 1'b0;
      meas_ready_evt_q <= 1'b0;
      epoch_drop_evt_q <= 1'b0;
    end else begin
      strobe_q.valid      <= s1_valid_q;
      strobe_q.index      <= s1_index_q;
      strobe_q.epoch      <= take;
      strobe_q.epoch_bank <= take & fill_bank;
      strobe_q.i          <= s1_i_q;
      strobe_q.q          <= s1_q_q;
      s2_valid_q          <= s1_valid_q;
      meas_ready_evt_q    <= settled;
      epoch_drop_evt_q    <= drop;
    end
  end

  // Decode the register access
  // An access waits while a strobe is in the pipeline, so a register write never meets a
  // hardware update and lands between two strobes.
  assign busy    = sample_i.valid | s1_valid_q | s2_valid_q;
  assign request = reg_req_i.valid & ~ready_q;
  assign accept  = request & ~busy;
  assign offset  = reg_req_i.addr[OffsetWidth-1:0];
  assign write   = reg_req_i.write;

  // Show a bank only after every slot has written its latch
  // The engines write the latches up to the end of their rotation, so a bank is reserved at its
  // epoch but becomes readable SettleCycles later.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_readable
    assign readable[bank] = full_q[bank] & (settle_q[bank] == '0);
  end
  assign settled       = (settle_q[0] == SettleWidth'(1)) | (settle_q[1] == SettleWidth'(1));
  assign any_full      = readable[oldest_q];
  assign oldest_sample = any_full ? bank_sample_q[oldest_q] : '0;

  always_comb begin
    known     = 1'b1;
    refused   = 1'b0;
    read_data = '0;
    unique case (offset)
      OffsetSampleLo:     read_data = count_lo_q;
      OffsetSampleHi:     read_data = sample_hi_q;
      OffsetEpochPeriod:  read_data = period_q;
      OffsetEpochNextLo:  read_data = next_lo_q;
      OffsetEpochNextHi:  read_data = next_hi_q;
      OffsetEpochCtrl:    read_data = DataWidth'(enable_q);
      OffsetMeasStatus:   read_data = DataWidth'({oldest_q, readable});
      OffsetMeasRelease:  refused = write & (~any_full | meas_owned_i);
      OffsetMeasSampleLo: read_data = oldest_sample[HalfWidth-1:0];
      OffsetMeasSampleHi: read_data = oldest_sample[cg_pkg::SampleWidth-1:HalfWidth];
      OffsetEpochDrops:   read_data = drops_q;
      default: begin
        known     = marks_known;
        read_data = marks_data;
      end
    endcase
  end

  // Free a bank for the host or for the record writer
  // The writer's request waits for a cycle without a strobe, like a host access, so a release
  // never meets an epoch. The host is refused while the writer owns the banks.
  assign host_release   = accept & write & (offset == OffsetMeasRelease) & any_full & ~meas_owned_i;
  assign writer_release = meas_release_i & ~busy & ~host_release;
  assign release_bank   = host_release | writer_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      rdata_q     <= '0;
      sample_hi_q <= '0;
    end else begin
      ready_q <= accept;
      if (accept) begin
        error_q <= ~known | refused;
        rdata_q <= (write || !known) ? '0 : read_data;
      end
      if (accept && !write && offset == OffsetSampleLo) begin
        sample_hi_q <= count_hi_q;
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_q;
    reg_rsp_o.rdata = rdata_q;
  end

  // Advance the epoch schedule
  // Host writes and epoch hits never fall on one cycle, because accept excludes strobe cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q     <= '0;
      next_lo_q    <= '0;
      next_hi_q    <= '0;
      next_carry_q <= 1'b0;
      enable_q     <= 1'b0;
    end else begin
      if (hit) begin
        next_lo_q    <= next_lo_sum;
        next_carry_q <= next_lo_carry;
        if (period_q == '0) begin
          enable_q <= 1'b0;
        end
      end else if (s2_valid_q) begin
        next_carry_q <= 1'b0;
      end

      if (s2_valid_q && next_carry_q) begin
        next_hi_q <= next_hi_q + half_t'(1);
      end

      if (accept && write) begin
        unique case (offset)
          OffsetEpochPeriod: period_q <= reg_req_i.wdata;
          OffsetEpochNextLo: next_lo_q <= reg_req_i.wdata;
          OffsetEpochNextHi: next_hi_q <= reg_req_i.wdata;
          OffsetEpochCtrl:   enable_q <= reg_req_i.wdata[0];
          default:           ;
        endcase
      end
    end
  end

  // Fill and free the banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q   <= '0;
      settle_q <= '{default: '0};
      oldest_q <= 1'b0;
      drops_q  <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (settle_q[bank] != '0) begin
          settle_q[bank] <= settle_q[bank] - SettleWidth'(1);
        end
      end
      if (take) begin
        full_q[fill_bank]   <= 1'b1;
        settle_q[fill_bank] <= SettleWidth'(SettleCycles);
      end
      if (drop && drops_q != '1) begin
        drops_q <= drops_q + half_t'(1);
      end
      if (release_bank) begin
        full_q[oldest_q] <= 1'b0;
        oldest_q         <= ~oldest_q;
      end
    end
  end

  // Record the epoch sample of each bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_sample_q <= '{default: '0};
    end else if (take) begin
      bank_sample_q[fill_bank] <= s1_index_q;
    end
  end

  assign strobe_o           = strobe_q;
  assign meas_bank_o        = oldest_q;
  assign meas_full_o        = any_full;
  assign meas_sample_o      = oldest_sample;
  assign meas_release_ack_o = writer_release;
  assign meas_ready_evt_o   = meas_ready_evt_q;
  assign epoch_drop_evt_o   = epoch_drop_evt_q;

  cg_timebase_marks u_marks (
      .clk           (clk),
      .rst_n         (rst_n),
      .sample_valid_i(sample_i.valid),
      .count_i       ({count_hi_q, count_lo_q}),
      .s1_valid_i    (s1_valid_q),
      .s2_valid_i    (s2_valid_q),
      .strobe_index_i(strobe_q.index),
      .event_i       (event_i),
      .accept_i      (accept),
      .write_i       (write),
      .offset_i      (offset),
      .wdata_i       (reg_req_i.wdata),
      .read_data_o   (marks_data),
      .known_o       (marks_known),
      .pps_o         (pps_o),
      .mark_valid_o  (mark_valid_o),
      .mark_o        (mark_o)
  );

  assign mark_evt_o = |mark_valid_o;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Expect samples at least the pacer interval apart
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_i.valid |=> !sample_i.valid [* (cg_pkg::CG_CFG.pacer_interval - 1)])
  else $error("samples closer than the pacer interval");

  // Number strobes one by one
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid_q |-> {count_hi_q, count_lo_q} == strobe_q.index + index_t'(1))
  else $error("strobe index does not follow the sample counter");

  assert property (@(posedge clk) disable iff (!rst_n) !sample_i.valid && !s1_valid_q |=> $stable(
      count_lo_q
  ) && $stable(
      count_hi_q
  ))
  else $error("sample counter moved without a strobe");

  // Keep the banks consistent
  assert property (@(posedge clk) disable iff (!rst_n) any_full |-> full_q[oldest_q])
  else $error("oldest bank is not full");

  assert property (@(posedge clk) disable iff (!rst_n) full_q[oldest_q] || !full_q[!oldest_q])
  else $error("younger bank full while the oldest is free");

  assert property (@(posedge clk) disable iff (!rst_n)
                   strobe_q.epoch |-> strobe_q.valid && full_q[strobe_q.epoch_bank])
  else $error("epoch strobe without a full bank");

  assert property (@(posedge clk) disable iff (!rst_n) !(take && release_bank))
  else $error("release met an epoch");

  // Free only a readable bank, and never for the host while the writer owns the banks
  assert property (@(posedge clk) disable iff (!rst_n) release_bank |-> any_full)
  else $error("bank released while none was readable");

  assert property (@(posedge clk) disable iff (!rst_n) meas_owned_i |-> !host_release)
  else $error("host released a bank the record writer owns");

  // Take or drop each epoch, never both
  assert property (@(posedge clk) disable iff (!rst_n) epoch_drop_evt_q |-> !strobe_q.epoch)
  else $error("epoch both filled and dropped");

  // Show a bank SettleCycles after its epoch, with one MEAS_READY pulse
  assert property (@(posedge clk) disable iff (!rst_n)
                   strobe_q.epoch |-> settle_q[strobe_q.epoch_bank] == SettleWidth'(SettleCycles))
  else $error("epoch bank not settling");

  assert property (@(posedge clk) disable iff (!rst_n) meas_ready_evt_q == |(readable & ~$past(
      readable
  )))
  else $error("MEAS_READY does not match a bank becoming readable");

  assert property (@(posedge clk) disable iff (!rst_n) $past(drops_q) == '1 |-> drops_q == '1)
  else $error("epoch drop count wrapped");

  // Answer exactly once per request
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> $past(reg_req_i.valid))
  else $error("timebase answered without a request");

  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> !ready_q)
  else $error("timebase answered twice");

  // Hold the request until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_i.valid && !ready_q |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("register request changed before ready");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
