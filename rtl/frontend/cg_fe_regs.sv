// Front-end registers

module cg_fe_regs #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  reg_req_t                                              reg_req_i,
    output reg_rsp_t                                              reg_rsp_o,
    // Chain input
    input  logic                                                  pop_i,
    output logic                                                  commit_o,
    input  logic                                                  commit_done_i,
    // Settings
    output logic                     [                 7:0]       scale_o,
    input  logic                                                  requant_busy_i,
    output logic                                                  dc_enable_o,
    output logic                     [                 3:0]       dc_shift_o,
    output cg_pkg::cg_fe_blank_cfg_t                              blank_cfg_o,
    output cg_pkg::cg_fe_agc_cfg_t                                agc_cfg_o,
    output logic                                                  round_sym_o,
    output logic                                                  req_bypass_o,
    output cg_pkg::cg_fe_notch_cfg_t [                 1:0]       notch_cfg_o,
    output logic                     [                15:0]       separation_o,
    output logic                                                  gain_write_o,
    output logic                     [cg_pkg::GainBits-1:0]       gain_wdata_o,
    output logic                                                  blank_clear_o,
    output logic                                                  clip_clear_o,
    // State
    input  logic                                                  active_i,
    input  logic                     [cg_pkg::GainBits-1:0]       gain_i,
    input  logic signed              [                19:0]       dc_i_i,
    input  logic signed              [                19:0]       dc_q_i,
    input  logic                     [                31:0]       blank_count_i,
    input  logic                     [                11:0]       blank_threshold_i,
    input  logic                     [                24:0]       blank_window_i,
    input  logic                     [                24:0]       agc_high_i,
    input  logic                     [                24:0]       agc_low_i,
    input  logic                     [                31:0]       agc_windows_i,
    input  logic                     [                31:0]       clips_i,
    input  logic signed              [                 1:0][15:0] notch_z_re_i,
    input  logic signed              [                 1:0][15:0] notch_z_im_i,
    input  logic                     [                 1:0][31:0] notch_power_i,
    input  logic                     [                 1:0]       notch_locked_i,
    input  logic                     [                 1:0]       notch_applied_i
);

  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int OffsetWidth = 8;
  localparam int GainBits = cg_pkg::GainBits;

  typedef logic [OffsetWidth-1:0] offset_t;

  // Register offsets
  localparam offset_t OffsetCtrl = 8'h00;
  localparam offset_t OffsetStatus = 8'h04;
  localparam offset_t OffsetGain = 8'h08;
  localparam offset_t OffsetStage = 8'h0C;
  localparam offset_t OffsetCommit = 8'h10;
  localparam offset_t OffsetApply = 8'h14;
  localparam offset_t OffsetApplied = 8'h18;
  localparam offset_t OffsetSample = 8'h1C;
  localparam offset_t OffsetDcCtrl = 8'h20;
  localparam offset_t OffsetDcI = 8'h24;
  localparam offset_t OffsetDcQ = 8'h28;
  localparam offset_t OffsetBlankCtrl = 8'h30;
  localparam offset_t OffsetBlankAuto = 8'h34;
  localparam offset_t OffsetBlankCount = 8'h38;
  localparam offset_t OffsetBlankThresh = 8'h3C;
  localparam offset_t OffsetBlankWindow = 8'h40;
  localparam offset_t OffsetAgcCtrl = 8'h50;
  localparam offset_t OffsetAgcTarget = 8'h54;
  localparam offset_t OffsetAgcHigh = 8'h58;
  localparam offset_t OffsetAgcLow = 8'h5C;
  localparam offset_t OffsetAgcWindows = 8'h60;
  localparam offset_t OffsetReqClips = 8'h64;
  localparam offset_t OffsetNotchSep = 8'h70;
  localparam offset_t OffsetNotch = 8'h80;
  localparam offset_t NotchStride = 8'h20;
  localparam offset_t NotchCtrl = 8'h00;
  localparam offset_t NotchInit = 8'h04;
  localparam offset_t NotchDet = 8'h08;
  localparam offset_t NotchZ = 8'h0C;
  localparam offset_t NotchPower = 8'h10;
  localparam offset_t NotchStatus = 8'h14;

  // Defined FE_STAGE bits
  localparam logic [11:0] StageMask = 12'hF7F;

  // Reset values
  localparam logic [7:0] ScaleReset = 8'd16;
  localparam logic [31:0] DcCtrlReset = 32'd10;
  localparam logic [31:0] BlankCtrlReset = 32'h0000_0FFF;
  localparam logic [31:0] BlankAutoReset = 32'hFFFF_0010;
  localparam logic [31:0] AgcCtrlReset = 32'h0070_1010;
  localparam logic [31:0] AgcTargetReset = 32'h0000_4008;
  localparam logic [31:0] NotchSepReset = 32'd1638;
  localparam logic [31:0] NotchCtrlReset = 32'h0808_E600;
  localparam logic [31:0] NotchDetReset = 32'h0100_0000;
  localparam logic [1:0][31:0] NotchInitReset = '{32'hCC79_25F5, 32'h3387_25F5};

  logic                          request;
  logic                          accept;
  offset_t                       offset;
  logic                          write;
  logic                          known;
  logic                          staged;
  logic                          refused;
  logic    [DataWidth-1:0]       read_data;
  logic                          in_notch;
  logic                          notch_index;
  offset_t                       notch_offset;
  logic                          ready_q;
  logic                          error_q;
  logic    [DataWidth-1:0]       rdata_q;

  logic    [          7:0]       scale_q;
  logic    [         11:0]       stage_q;
  logic    [          3:0]       dc_ctrl_q;
  logic    [         31:0]       blank_ctrl_q;
  logic    [         31:0]       blank_auto_q;
  logic    [         31:0]       agc_ctrl_q;
  logic    [         31:0]       agc_target_q;
  logic    [         15:0]       separation_q;
  logic    [          1:0][31:0] notch_ctrl_q;
  logic    [          1:0][31:0] notch_init_q;
  logic    [          1:0][31:0] notch_det_q;
  logic    [         31:0]       apply_q;
  logic    [         31:0]       applied_q;
  logic    [         31:0]       sample_q;
  logic                          armed_q;
  logic                          answering_q;
  logic                          at_apply_q;
  logic                          in_flight_q;
  logic                          take;
  logic                          pending;

  // Decode the access
  assign request = reg_req_i.valid & ~ready_q;
  assign offset = reg_req_i.addr[OffsetWidth-1:0];
  assign write = reg_req_i.write;
  assign in_notch = (offset >= OffsetNotch) && (offset < OffsetNotch + 2 * NotchStride);
  assign notch_index = offset[5];
  assign notch_offset = offset & (NotchStride - offset_t'(1));
  assign pending = armed_q | in_flight_q;

  always_comb begin
    known  = 1'b1;
    staged = 1'b0;
    unique case (offset)
      OffsetCtrl, OffsetStatus, OffsetGain, OffsetApplied, OffsetSample, OffsetDcI, OffsetDcQ,
      OffsetBlankCount, OffsetBlankThresh, OffsetBlankWindow, OffsetAgcHigh, OffsetAgcLow,
      OffsetAgcWindows, OffsetReqClips, OffsetCommit:
      ;
      OffsetApply, OffsetStage, OffsetDcCtrl, OffsetBlankCtrl, OffsetBlankAuto, OffsetAgcCtrl,
      OffsetAgcTarget, OffsetNotchSep:
      staged = 1'b1;
      default: begin
        known  = in_notch && notch_offset <= NotchStatus;
        staged = in_notch && notch_offset <= NotchDet;
      end
    endcase
  end

  // Refuse staged writes and a second commit while one is pending
  assign refused = write & pending & (staged | ((offset == OffsetCommit) & ~reg_req_i.wdata[1]));

  // Hold a scale write while a sample is past the multiplier
  // The write then lands between two strobes, so every strobe uses exactly one scale.
  assign accept  = request & ~(write & (offset == OffsetCtrl) & requant_busy_i);

  // Read the registers
  always_comb begin
    read_data = '0;
    unique case (offset)
      OffsetCtrl: read_data = DataWidth'(scale_q);
      OffsetStatus:
      read_data = DataWidth'({pending, notch_locked_i[1], notch_locked_i[0], active_i});
      OffsetGain: read_data = DataWidth'(gain_i);
      OffsetStage: read_data = DataWidth'(stage_q);
      OffsetApply: read_data = apply_q;
      OffsetApplied: read_data = applied_q;
      OffsetSample: read_data = sample_q;
      OffsetDcCtrl: read_data = DataWidth'(dc_ctrl_q);
      OffsetDcI: read_data = DataWidth'(dc_i_i);
      OffsetDcQ: read_data = DataWidth'(dc_q_i);
      OffsetBlankCtrl: read_data = blank_ctrl_q;
      OffsetBlankAuto: read_data = blank_auto_q;
      OffsetBlankCount: read_data = blank_count_i;
      OffsetBlankThresh: read_data = DataWidth'(blank_threshold_i);
      OffsetBlankWindow: read_data = DataWidth'(blank_window_i);
      OffsetAgcCtrl: read_data = agc_ctrl_q;
      OffsetAgcTarget: read_data = agc_target_q;
      OffsetAgcHigh: read_data = DataWidth'(agc_high_i);
      OffsetAgcLow: read_data = DataWidth'(agc_low_i);
      OffsetAgcWindows: read_data = agc_windows_i;
      OffsetReqClips: read_data = clips_i;
      OffsetNotchSep: read_data = DataWidth'(separation_q);
      OffsetCommit: read_data = '0;
      default: begin
        unique case (notch_offset)
          NotchCtrl: read_data = notch_ctrl_q[notch_index];
          NotchInit: read_data = notch_init_q[notch_index];
          NotchDet: read_data = notch_det_q[notch_index];
          NotchZ: read_data = {notch_z_im_i[notch_index], notch_z_re_i[notch_index]};
          NotchPower: read_data = notch_power_i[notch_index];
          NotchStatus:
          read_data = DataWidth'({notch_applied_i[notch_index], notch_locked_i[notch_index]});
          default: read_data = '0;
        endcase
      end
    endcase
  end

  // Answer and store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      error_q      <= 1'b0;
      rdata_q      <= '0;
      scale_q      <= ScaleReset;
      stage_q      <= '0;
      dc_ctrl_q    <= DcCtrlReset[3:0];
      blank_ctrl_q <= BlankCtrlReset;
      blank_auto_q <= BlankAutoReset;
      agc_ctrl_q   <= AgcCtrlReset;
      agc_target_q <= AgcTargetReset;
      separation_q <= NotchSepReset[15:0];
      notch_ctrl_q <= {NotchCtrlReset, NotchCtrlReset};
      notch_init_q <= NotchInitReset;
      notch_det_q  <= {NotchDetReset, NotchDetReset};
      apply_q      <= '0;
    end else begin
      ready_q <= accept;
      if (accept) begin
        error_q <= ~known | refused;
        rdata_q <= (write || !known) ? '0 : read_data;
      end
      if (accept && write && known && !refused) begin
        unique case (offset)
          OffsetCtrl:      scale_q <= reg_req_i.wdata[7:0];
          OffsetStage:     stage_q <= reg_req_i.wdata[11:0] & StageMask;
          OffsetApply:     apply_q <= reg_req_i.wdata;
          OffsetDcCtrl:    dc_ctrl_q <= reg_req_i.wdata[3:0];
          OffsetBlankCtrl: blank_ctrl_q <= reg_req_i.wdata & 32'h00FF_0FFF;
          OffsetBlankAuto: blank_auto_q <= reg_req_i.wdata & 32'hFFFF_00FF;
          OffsetAgcCtrl:   agc_ctrl_q <= reg_req_i.wdata & 32'h00FF_FF1F;
          OffsetAgcTarget: agc_target_q <= reg_req_i.wdata & 32'h0000_FFFF;
          OffsetNotchSep:  separation_q <= reg_req_i.wdata[15:0];
          default: begin
            if (in_notch && notch_offset == NotchCtrl) begin
              notch_ctrl_q[notch_index] <= reg_req_i.wdata & 32'h0F1F_FF03;
            end
            if (in_notch && notch_offset == NotchInit) begin
              notch_init_q[notch_index] <= reg_req_i.wdata;
            end
            if (in_notch && notch_offset == NotchDet) begin
              notch_det_q[notch_index] <= reg_req_i.wdata;
            end
          end
        endcase
      end
    end
  end

  // Mark the committed sample
  // An immediate commit skips a pop in its own response cycle, because the
  // host interface raises bvalid one cycle later and the commit must take
  // the first sample after that response.
  assign take = armed_q & pop_i & (at_apply_q ? sample_q == apply_q : ~answering_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      answering_q <= 1'b0;
      at_apply_q  <= 1'b0;
      in_flight_q <= 1'b0;
      applied_q   <= '0;
      sample_q    <= '0;
    end else begin
      if (pop_i) begin
        sample_q <= sample_q + 32'd1;
      end
      answering_q <= accept && write && offset == OffsetCommit && !refused;
      if (take) begin
        armed_q     <= 1'b0;
        in_flight_q <= 1'b1;
        applied_q   <= sample_q;
      end else if (accept && write && offset == OffsetCommit && !refused) begin
        armed_q    <= ~reg_req_i.wdata[1];
        at_apply_q <= reg_req_i.wdata[0];
      end
      if (commit_done_i) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  assign reg_rsp_o.ready = ready_q;
  assign reg_rsp_o.error = error_q;
  assign reg_rsp_o.rdata = rdata_q;

  assign commit_o = take;
  assign scale_o = scale_q;
  assign dc_enable_o = stage_q[0];
  assign round_sym_o = stage_q[5];
  assign req_bypass_o = stage_q[6];
  assign dc_shift_o = dc_ctrl_q;
  assign separation_o = separation_q;
  assign gain_write_o = accept & write & (offset == OffsetGain);
  assign gain_wdata_o = reg_req_i.wdata[GainBits-1:0];
  assign blank_clear_o = accept & write & (offset == OffsetBlankCount);
  assign clip_clear_o = accept & write & (offset == OffsetReqClips);

  assign blank_cfg_o = '{
          enable: stage_q[1],
          auto_threshold: stage_q[2],
          threshold: blank_ctrl_q[11:0],
          hold: blank_ctrl_q[23:16],
          factor: blank_auto_q[7:0],
          rate_limit: blank_auto_q[31:16],
          window: agc_ctrl_q[4:0]
      };

  assign agc_cfg_o = '{
          enable: stage_q[3],
          freeze: stage_q[4],
          window: agc_ctrl_q[4:0],
          low: agc_ctrl_q[15:8],
          high: agc_ctrl_q[23:16],
          target_low: agc_target_q[15:8],
          target_high: agc_target_q[7:0]
      };

  for (genvar n = 0; n < 2; n++) begin : g_notch_cfg
    assign notch_cfg_o[n] = '{
            mode: stage_q[9+2*n-:2],
            radius: notch_ctrl_q[n][15:8],
            mu: notch_ctrl_q[n][20:16],
            power_shift: notch_ctrl_q[n][27:24],
            init_re: notch_init_q[n][15:0],
            init_im: notch_init_q[n][31:16],
            threshold: notch_det_q[n]
        };
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Answer exactly once per request
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> $past(reg_req_i.valid))
  else $error("front end answered without a request");

  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> !ready_q)
  else $error("front end answered twice");

  // Hold the request until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_i.valid && !ready_q |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("register request changed before ready");

  // Change the scale only between samples
  assert property (@(posedge clk) disable iff (!rst_n) requant_busy_i |=> $stable(scale_q))
  else $error("scale changed under a sample");

  // Keep the staged settings while a commit is pending
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q |=> $stable(
      {
        stage_q,
        dc_ctrl_q,
        blank_ctrl_q,
        blank_auto_q,
        agc_ctrl_q,
        agc_target_q,
        separation_q,
        notch_ctrl_q,
        notch_init_q,
        notch_det_q
      }
  ))
  else $error("staged setting changed under a commit");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
