// Sample front end

module cg_frontend #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t
) (
    input  logic                                      clk_adc,
    input  logic                                      rst_adc_n,
    input  logic               [ cg_pkg::AdcBits-1:0] adc_i,
    input  logic               [ cg_pkg::AdcBits-1:0] adc_q,
    output logic               [cg_pkg::GainBits-1:0] agc_gain_o,
    input  logic                                      clk_core,
    input  logic                                      rst_core_n,
    output cg_pkg::cg_sample_t                        sample_o,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output logic                                      gap_evt_o,
    output logic                                      overflow_evt_o
);

  localparam int AdcBits = cg_pkg::AdcBits;
  localparam int GainBits = cg_pkg::GainBits;
  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int FifoDepth = cg_pkg::CG_CFG.sample_fifo_depth;
  localparam int ScaleBits = 8;
  localparam int OffsetWidth = 8;

  // Register offsets
  localparam logic [OffsetWidth-1:0] OffsetCtrl = 8'h00;
  localparam logic [OffsetWidth-1:0] OffsetStatus = 8'h04;
  localparam logic [OffsetWidth-1:0] OffsetGain = 8'h08;

  // Reset values
  localparam logic [ScaleBits-1:0] ScaleReset = 8'd16;
  localparam logic [GainBits-1:0] GainReset = 6'd32;

  typedef struct packed {
    logic signed [AdcBits-1:0] i;
    logic signed [AdcBits-1:0] q;
  } adc_pair_t;

  // ADC domain
  adc_pair_t                   adc_pair_q;
  logic                        adc_valid_q;
  logic                        fifo_full;
  logic                        overflow_adc;

  // Core domain sample path
  logic                        fifo_valid;
  adc_pair_t                   fifo_data;
  logic                        fifo_pop;
  adc_pair_t                   raw_q;
  logic                        raw_valid_q;
  adc_pair_t                   clean;
  logic                        clean_valid;
  logic                        requant_busy;
  logic                        active;

  // Registers
  logic                        request;
  logic                        accept;
  logic      [OffsetWidth-1:0] offset;
  logic                        known;
  logic      [  DataWidth-1:0] read_data;
  logic                        ctrl_write;
  logic                        gain_write;
  logic                        ready_q;
  logic                        error_q;
  logic      [  DataWidth-1:0] rdata_q;
  logic      [  ScaleBits-1:0] scale_q;
  logic      [   GainBits-1:0] gain_q;
  logic                        gain_send_q;
  logic                        gain_busy;

  // Register the ADC sample
  always_ff @(posedge clk_adc or negedge rst_adc_n) begin
    if (!rst_adc_n) begin
      adc_pair_q  <= '0;
      adc_valid_q <= 1'b0;
    end else begin
      adc_pair_q  <= '{i: adc_i, q: adc_q};
      adc_valid_q <= 1'b1;
    end
  end

  // Cross into the core
  // The write side refuses samples while either domain is in reset, and a sample refused for a
  // full FIFO counts as an overflow.
  // Waive the open write ready, as a refused sample is dropped and only the full flag matters.
  // verilator lint_off PINCONNECTEMPTY
  cg_async_fifo #(
      .data_t(adc_pair_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .wr_clk    (clk_adc),
      .wr_rst_n  (rst_adc_n),
      .wr_valid_i(adc_valid_q),
      .wr_data_i (adc_pair_q),
      .wr_ready_o(),
      .wr_full_o (fifo_full),
      .rd_clk    (clk_core),
      .rd_rst_n  (rst_core_n),
      .rd_valid_o(fifo_valid),
      .rd_data_o (fifo_data),
      .rd_ready_i(fifo_pop)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign overflow_adc = adc_valid_q & fifo_full;

  cg_pulse_sync u_overflow_sync (
      .src_clk    (clk_adc),
      .src_rst_n  (rst_adc_n),
      .src_pulse_i(overflow_adc),
      .dst_clk    (clk_core),
      .dst_rst_n  (rst_core_n),
      .dst_pulse_o(overflow_evt_o)
  );

  // Pace the samples
  cg_fe_pacer u_pacer (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .fifo_valid_i(fifo_valid),
      .fifo_pop_o  (fifo_pop),
      .active_o    (active),
      .gap_evt_o   (gap_evt_o)
  );

  // Register the FIFO output
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      raw_valid_q <= 1'b0;
      raw_q       <= '0;
    end else begin
      raw_valid_q <= fifo_pop;
      if (fifo_pop) begin
        raw_q <= fifo_data;
      end
    end
  end

  // Clean the sample
  // DC removal, the pulse blanker, the notch filters and the AGC statistics are placed here,
  // between the FIFO register and the requantizer. The pacer leaves them ten cycles per sample,
  // and every stage added here must carry the valid flag along with the data.
  assign clean_valid = raw_valid_q;
  assign clean       = raw_q;

  // Requantize to four bits
  cg_fe_requant u_requant (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .valid_i (clean_valid),
      .i_i     (clean.i),
      .q_i     (clean.q),
      .scale_i (scale_q),
      .sample_o(sample_o),
      .busy_o  (requant_busy)
  );

  // Decode the register access
  assign request = reg_req_i.valid & ~ready_q;
  assign offset  = reg_req_i.addr[OffsetWidth-1:0];

  always_comb begin
    known     = 1'b1;
    read_data = '0;
    unique case (offset)
      OffsetCtrl:   read_data = DataWidth'(scale_q);
      OffsetStatus: read_data = DataWidth'(active);
      OffsetGain:   read_data = DataWidth'(gain_q);
      default:      known = 1'b0;
    endcase
  end

  // Hold a scale write while a sample is past the multiplier
  // The write then lands between two strobes, so every strobe uses exactly one scale and the
  // scale changes at the strobe that follows the response.
  assign ctrl_write = reg_req_i.write & (offset == OffsetCtrl);
  assign gain_write = reg_req_i.write & (offset == OffsetGain);
  assign accept = request & ~(ctrl_write & requant_busy);

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      rdata_q     <= '0;
      scale_q     <= ScaleReset;
      gain_q      <= GainReset;
      gain_send_q <= 1'b0;
    end else begin
      ready_q     <= accept;
      gain_send_q <= accept & gain_write;
      if (accept) begin
        error_q <= ~known;
        rdata_q <= (reg_req_i.write || !known) ? '0 : read_data;
      end
      if (accept && ctrl_write) begin
        scale_q <= reg_req_i.wdata[ScaleBits-1:0];
      end
      if (accept && gain_write) begin
        gain_q <= reg_req_i.wdata[GainBits-1:0];
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_q;
    reg_rsp_o.rdata = rdata_q;
  end

  // Send the gain word to the ADC domain
  // A write made while the previous word is crossing is sent once it has been acknowledged.
  cg_bus_sync #(
      .Width     (GainBits),
      .ResetValue(GainReset)
  ) u_gain_sync (
      .src_clk   (clk_core),
      .src_rst_n (rst_core_n),
      .src_data_i(gain_q),
      .src_send_i(gain_send_q),
      .src_busy_o(gain_busy),
      .dst_clk   (clk_adc),
      .dst_rst_n (rst_adc_n),
      .dst_data_o(agc_gain_o)
  );

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Answer exactly once per request
  assert property (@(posedge clk_core) disable iff (!rst_core_n) ready_q |-> $past(reg_req_i.valid))
  else $error("front end answered without a request");

  assert property (@(posedge clk_core) disable iff (!rst_core_n) ready_q |=> !ready_q)
  else $error("front end answered twice");

  // Hold the request until ready
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   reg_req_i.valid && !ready_q |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("register request changed before ready");

  // Change the scale only between samples
  assert property (@(posedge clk_core) disable iff (!rst_core_n) requant_busy |=> $stable(scale_q))
  else $error("scale changed under a sample");

  // Issue samples at least the pacer interval apart
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
                   sample_o.valid |=> !sample_o.valid [* (cg_pkg::CG_CFG.pacer_interval - 1)])
  else $error("samples closer than the pacer interval");

  // Queue every gain write for the crossing
  assert property (@(posedge clk_core) disable iff (!rst_core_n) gain_send_q |=> gain_busy)
  else $error("gain write not queued");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
