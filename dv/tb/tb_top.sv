// Top-level testbench wrapper

module tb_top
  import cg_pkg::*;
(
    input  logic                clk_adc,
    input  logic                rst_adc_n,
    input  logic                clk_core,
    input  logic                rst_core_n,
    input  logic [ AdcBits-1:0] adc_i,
    input  logic [ AdcBits-1:0] adc_q,
    output logic [GainBits-1:0] agc_gain,
    output logic                pps_out,
    input  logic [         1:0] event_in,
    output logic                irq,

    // Host slave
    input  logic [  HostAddrWidth-1:0] s_awaddr,
    input  logic [                2:0] s_awprot,
    input  logic                       s_awvalid,
    output logic                       s_awready,
    input  logic [  HostDataWidth-1:0] s_wdata,
    input  logic [HostDataWidth/8-1:0] s_wstrb,
    input  logic                       s_wvalid,
    output logic                       s_wready,
    output logic [                1:0] s_bresp,
    output logic                       s_bvalid,
    input  logic                       s_bready,
    input  logic [  HostAddrWidth-1:0] s_araddr,
    input  logic [                2:0] s_arprot,
    input  logic                       s_arvalid,
    output logic                       s_arready,
    output logic [  HostDataWidth-1:0] s_rdata,
    output logic [                1:0] s_rresp,
    output logic                       s_rvalid,
    input  logic                       s_rready,

    // Memory master
    output logic [    MemIdWidth-1:0] m_awid,
    output logic [  MemAddrWidth-1:0] m_awaddr,
    output logic [               7:0] m_awlen,
    output logic [               2:0] m_awsize,
    output logic [               1:0] m_awburst,
    output logic [               3:0] m_awcache,
    output logic [               2:0] m_awprot,
    output logic                      m_awvalid,
    input  logic                      m_awready,
    output logic [  MemDataWidth-1:0] m_wdata,
    output logic [MemDataWidth/8-1:0] m_wstrb,
    output logic                      m_wlast,
    output logic                      m_wvalid,
    input  logic                      m_wready,
    input  logic [    MemIdWidth-1:0] m_bid,
    input  logic [               1:0] m_bresp,
    input  logic                      m_bvalid,
    output logic                      m_bready,

    // Sample strobe probe
    output logic                   strobe_valid,
    output logic [SampleWidth-1:0] strobe_index,
    output logic                   strobe_epoch,
    output logic [ SampleBits-1:0] strobe_i,
    output logic [ SampleBits-1:0] strobe_q,

    // Dump stream probe
    output logic                         dump_valid,
    output logic                         dump_ready,
    output logic [     ChannelWidth-1:0] dump_channel,
    output logic [      SampleWidth-1:0] dump_sample,
    output logic [                 31:0] dump_period_count,
    output logic [    MsInCodeWidth-1:0] dump_ms_in_code,
    output logic [OverlayIndexWidth-1:0] dump_overlay_index,
    output logic [                 31:0] dump_carr_freq,
    output logic [                 31:0] dump_code_freq,
    output logic [                  1:0] dump_pilot_sel,
    output logic                         dump_b6_blank,
    output logic                         dump_b6_invert,
    output logic [    MsInCodeWidth-1:0] dump_code_ms,
    output logic [  OverlayLenWidth-1:0] dump_overlay_len,
    output logic [          MaskLen-1:0] dump_mask,
    output logic [ 6*TapOffsetWidth-1:0] dump_offsets,
    output logic [      WeightWidth-1:0] dump_rho,
    output logic [      WeightWidth-1:0] dump_beta,
    output logic [     TlpModeWidth-1:0] dump_tlp_mode,
    output logic                         dump_coef_bank,
    output logic [      DumpMsWidth-1:0] dump_dump_ms,
    output logic                         dump_overlay_wipe,
    output logic                         dump_saturated,
    output logic                         dump_restart,
    output logic [      CmdSeqWidth-1:0] dump_cmd_seq,
    output logic [       StateWidth-1:0] dump_state,
    output logic                         dump_overlay_bit,
    output logic [ NumTaps*AccWidth-1:0] dump_acc_i,
    output logic [ NumTaps*AccWidth-1:0] dump_acc_q,

    // TLP result stream probe; loop_chain is high while the chain is probed
    output logic                         loop_chain,
    output logic                         tlp_valid,
    output logic                         tlp_ready,
    output logic [     ChannelWidth-1:0] tlp_channel,
    output logic [      SampleWidth-1:0] tlp_sample,
    output logic [      CmdSeqWidth-1:0] tlp_cmd_seq,
    output logic                         tlp_restart,
    output logic                         tlp_closed_loop,
    output logic [                  3:0] tlp_exponent,
    output logic [                 15:0] tlp_prompt_i,
    output logic [                 15:0] tlp_prompt_q,
    output logic [                 31:0] tlp_phase_error,
    output logic [                 31:0] tlp_freq_error,
    output logic [                 17:0] tlp_code_error,
    output logic [                 31:0] tlp_carr_freq,
    output logic [                 31:0] tlp_code_freq,
    output logic [                 31:0] tlp_carr_step,
    output logic [      DumpMsWidth-1:0] tlp_dump_ms,
    output logic                         tlp_overlay_wipe,
    output logic [       StateWidth-1:0] tlp_info_state,
    output logic [    MsInCodeWidth-1:0] tlp_info_ms_in_code,
    output logic [OverlayIndexWidth-1:0] tlp_info_overlay_index,
    output logic                         tlp_info_overlay_bit,
    output logic [    MsInCodeWidth-1:0] tlp_info_code_ms,
    output logic [  OverlayLenWidth-1:0] tlp_info_overlay_len,
    output logic [   TapOffsetWidth-1:0] tlp_info_off_ve,
    output logic [   TapOffsetWidth-1:0] tlp_info_off_vl,
    output logic                         tlp_info_saturated,
    output logic [                 95:0] tlp_info_rails,

    // Lock estimator result probe, beside the TLP result it carries
    output logic                    lock_valid,
    output logic                    lock_ready,
    output logic [ChannelWidth-1:0] lock_channel,
    output logic [   LockWidth-1:0] lock_flags,
    output logic                    lock_cn0_valid,
    output logic [    Cn0Width-1:0] lock_cn0,
    output logic [            15:0] lock_pli,

    // Update stream probe
    output logic                         update_valid,
    output logic                         update_ready,
    output logic [     ChannelWidth-1:0] update_channel,
    output logic [       ApplyWidth-1:0] update_apply,
    output logic [      CmdSeqWidth-1:0] update_cmd_seq,
    output logic [                 31:0] update_carr_freq,
    output logic [                 31:0] update_code_freq,
    output logic [   TapOffsetWidth-1:0] update_code_step,
    output logic [                 31:0] update_carr_step,
    output logic [OverlayIndexWidth-1:0] update_overlay_step,
    output logic [      DumpMsWidth-1:0] update_dump_ms,
    output logic                         update_overlay_wipe,
    output logic [       StateWidth-1:0] update_state,
    output logic [        LockWidth-1:0] update_lock,
    output logic [         Cn0Width-1:0] update_cn0,

    // Acquisition snapshot preload, written on the falling core edge
    input logic                                 acq_preload_valid,
    input logic [ cg_acq_pkg::SnapRowWidth-1:0] acq_preload_row,
    input logic [cg_acq_pkg::SnapWordWidth-1:0] acq_preload_word,
    input logic                                 acq_hold_valid,
    input logic [                         63:0] acq_hold_date,
    input logic [                         17:0] acq_hold_length
);

  cg_axil_req_t   s_axil_req;
  cg_axil_rsp_t   s_axil_rsp;
  cg_axi_wr_req_t m_axi_req;
  cg_axi_wr_rsp_t m_axi_rsp;

  // Pack the host request
  always_comb begin
    s_axil_req         = '0;
    s_axil_req.awaddr  = s_awaddr;
    s_axil_req.awprot  = s_awprot;
    s_axil_req.awvalid = s_awvalid;
    s_axil_req.wdata   = s_wdata;
    s_axil_req.wstrb   = s_wstrb;
    s_axil_req.wvalid  = s_wvalid;
    s_axil_req.bready  = s_bready;
    s_axil_req.araddr  = s_araddr;
    s_axil_req.arprot  = s_arprot;
    s_axil_req.arvalid = s_arvalid;
    s_axil_req.rready  = s_rready;
  end

  assign s_awready = s_axil_rsp.awready;
  assign s_wready  = s_axil_rsp.wready;
  assign s_bresp   = s_axil_rsp.bresp;
  assign s_bvalid  = s_axil_rsp.bvalid;
  assign s_arready = s_axil_rsp.arready;
  assign s_rdata   = s_axil_rsp.rdata;
  assign s_rresp   = s_axil_rsp.rresp;
  assign s_rvalid  = s_axil_rsp.rvalid;

  // Pack the memory response
  always_comb begin
    m_axi_rsp         = '0;
    m_axi_rsp.awready = m_awready;
    m_axi_rsp.wready  = m_wready;
    m_axi_rsp.bid     = m_bid;
    m_axi_rsp.bresp   = m_bresp;
    m_axi_rsp.bvalid  = m_bvalid;
  end

  assign m_awid    = m_axi_req.awid;
  assign m_awaddr  = m_axi_req.awaddr;
  assign m_awlen   = m_axi_req.awlen;
  assign m_awsize  = m_axi_req.awsize;
  assign m_awburst = m_axi_req.awburst;
  assign m_awcache = m_axi_req.awcache;
  assign m_awprot  = m_axi_req.awprot;
  assign m_awvalid = m_axi_req.awvalid;
  assign m_wdata   = m_axi_req.wdata;
  assign m_wstrb   = m_axi_req.wstrb;
  assign m_wlast   = m_axi_req.wlast;
  assign m_wvalid  = m_axi_req.wvalid;
  assign m_bready  = m_axi_req.bready;

  // Preload the acquisition snapshot between core edges
  // A synthesized netlist has no preload tasks, so its build leaves them out and its tests must
  // not preload.
`ifndef CG_GATE_LEVEL
  always @(negedge clk_core) begin
    if (acq_preload_valid) dut.u_acq.preload_snapshot_row(acq_preload_row, acq_preload_word);
    if (acq_hold_valid) dut.u_acq.hold_preloaded_snapshot(acq_hold_date, acq_hold_length);
  end
`endif

  cg_top dut (
      .clk_adc   (clk_adc),
      .rst_adc_n (rst_adc_n),
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .adc_i     (adc_i),
      .adc_q     (adc_q),
      .agc_gain  (agc_gain),
      .pps_out   (pps_out),
      .event_in  (event_in),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_req (m_axi_req),
      .m_axi_rsp (m_axi_rsp),
      .irq       (irq)
  );

  // Observation points
  // Synthesis splits the wide nets of the top into bits, so the gate-level build reads them
  // through the tap macros that the stitch script writes beside the netlist.
`ifdef CG_GATE_LEVEL
`include "cg_gate_taps.svh"
`else
`define CG_TAP_STROBE dut.strobe
`define CG_TAP_DUMP_OUT dut.dump_out
`define CG_TAP_TLP_RESULT dut.tlp_result
`define CG_TAP_LOCK_RESULT dut.lock_result
`define CG_TAP_LOOP_UPDATE dut.loop_update
`endif

  cg_strobe_t strobe;
  cg_dump_t   dump;

  assign strobe = `CG_TAP_STROBE;
  assign dump = `CG_TAP_DUMP_OUT;
  assign dump_valid = dut.dump_out_valid;
  assign dump_ready = dut.dump_out_ready;

  assign strobe_valid = strobe.valid;
  assign strobe_index = strobe.index;
  assign strobe_epoch = strobe.epoch;
  assign strobe_i = strobe.i;
  assign strobe_q = strobe.q;

  // Flatten the dump record
  assign dump_channel = dump.channel;
  assign dump_sample = dump.sample;
  assign dump_period_count = dump.period_count;
  assign dump_ms_in_code = dump.ms_in_code;
  assign dump_overlay_index = dump.overlay_index;
  assign dump_carr_freq = dump.carr_freq;
  assign dump_code_freq = dump.code_freq;
  assign dump_pilot_sel = dump.settings.pilot_sel;
  assign dump_b6_blank = dump.settings.b6_blank;
  assign dump_b6_invert = dump.settings.b6_invert;
  assign dump_code_ms = dump.settings.code_ms;
  assign dump_overlay_len = dump.settings.overlay_len;
  assign dump_mask = dump.settings.mask;
  assign dump_offsets = {
    dump.settings.off_l6,
    dump.settings.off_e6,
    dump.settings.off_vl,
    dump.settings.off_l,
    dump.settings.off_e,
    dump.settings.off_ve
  };
  assign dump_rho = dump.settings.rho;
  assign dump_beta = dump.settings.beta;
  assign dump_tlp_mode = dump.settings.tlp_mode;
  assign dump_coef_bank = dump.settings.coef_bank;
  assign dump_dump_ms = dump.dump_ms;
  assign dump_overlay_wipe = dump.overlay_wipe;
  assign dump_saturated = dump.saturated;
  assign dump_restart = dump.restart;
  assign dump_cmd_seq = dump.cmd_seq;
  assign dump_state = dump.state;
  assign dump_overlay_bit = dump.overlay_bit;

  // Loop chain streams
  cg_tlp_result_t  tlp;
  cg_lock_result_t lock;
  cg_update_t      update;

  assign loop_chain = 1'b1;
  assign tlp = `CG_TAP_TLP_RESULT;
  assign tlp_valid = dut.tlp_result_valid;
  assign tlp_ready = dut.tlp_result_ready;
  assign lock = `CG_TAP_LOCK_RESULT;
  assign lock_valid = dut.lock_result_valid;
  assign lock_ready = dut.lock_result_ready;
  assign update = `CG_TAP_LOOP_UPDATE;
  assign update_valid = dut.loop_update_valid;
  assign update_ready = dut.loop_update_ready;

  assign tlp_channel = tlp.channel;
  assign tlp_sample = tlp.sample;
  assign tlp_cmd_seq = tlp.cmd_seq;
  assign tlp_restart = tlp.restart;
  assign tlp_closed_loop = tlp.closed_loop;
  assign tlp_exponent = tlp.exponent;
  assign tlp_prompt_i = tlp.prompt_i;
  assign tlp_prompt_q = tlp.prompt_q;
  assign tlp_phase_error = tlp.phase_error;
  assign tlp_freq_error = tlp.freq_error;
  assign tlp_code_error = tlp.code_error;
  assign tlp_carr_freq = tlp.carr_freq;
  assign tlp_code_freq = tlp.code_freq;
  assign tlp_carr_step = tlp.carr_step;
  assign tlp_dump_ms = tlp.dump_ms;
  assign tlp_overlay_wipe = tlp.overlay_wipe;
  assign tlp_info_state = tlp.info.state;
  assign tlp_info_ms_in_code = tlp.info.ms_in_code;
  assign tlp_info_overlay_index = tlp.info.overlay_index;
  assign tlp_info_overlay_bit = tlp.info.overlay_bit;
  assign tlp_info_code_ms = tlp.info.code_ms;
  assign tlp_info_overlay_len = tlp.info.overlay_len;
  assign tlp_info_off_ve = tlp.info.off_ve;
  assign tlp_info_off_vl = tlp.info.off_vl;
  assign tlp_info_saturated = tlp.info.saturated;
  assign tlp_info_rails = {
    tlp.info.vl_q, tlp.info.vl_i, tlp.info.p_q, tlp.info.p_i, tlp.info.ve_q, tlp.info.ve_i
  };

  assign lock_channel = lock.tlp.channel;
  assign lock_flags = lock.lock;
  assign lock_cn0_valid = lock.cn0_valid;
  assign lock_cn0 = lock.cn0;
  assign lock_pli = lock.pli;

  assign update_channel = update.channel;
  assign update_apply = update.apply;
  assign update_cmd_seq = update.cmd_seq;
  assign update_carr_freq = update.carr_freq;
  assign update_code_freq = update.code_freq;
  assign update_code_step = update.code_step;
  assign update_carr_step = update.carr_step;
  assign update_overlay_step = update.overlay_step;
  assign update_dump_ms = update.dump_ms;
  assign update_overlay_wipe = update.overlay_wipe;
  assign update_state = update.state;
  assign update_lock = update.lock;
  assign update_cn0 = update.cn0;

  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_tap
    assign dump_acc_i[tap*AccWidth+:AccWidth] = dump.acc[tap].i;
    assign dump_acc_q[tap*AccWidth+:AccWidth] = dump.acc[tap].q;
  end

  // Host slave holds its responses
  a_bvalid_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable(
      s_bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    s_rvalid && !s_rready |=> s_rvalid && $stable(
      s_rdata
  ) && $stable(
      s_rresp
  ));

  // Both AXI ports are quiet in core reset
  a_quiet_in_reset :
  assert property (@(posedge clk_core)
    !rst_core_n |-> !s_awready && !s_wready && !s_arready && !s_bvalid && !s_rvalid
                    && !m_awvalid && !m_wvalid);

  // Dump stream holds a record until it is taken
  a_dump_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    dump_valid && !dump_ready |=> dump_valid && $stable(
      dump
  ));

  // Memory master holds AW and W until they are taken
  a_m_aw_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    m_awvalid && !m_awready |=> m_awvalid && $stable(
      m_awaddr
  ) && $stable(
      m_awlen
  ) && $stable(
      m_awid
  ));

  a_m_w_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    m_wvalid && !m_wready |=> m_wvalid && $stable(
      m_wdata
  ) && $stable(
      m_wlast
  ));

  // Responses are OKAY or SLVERR
  a_bresp_legal :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    s_bvalid |-> s_bresp == AxiRespOkay || s_bresp == AxiRespSlvErr);

  a_rresp_legal :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    s_rvalid |-> s_rresp == AxiRespOkay || s_rresp == AxiRespSlvErr);

endmodule
