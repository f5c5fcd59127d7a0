// Gate-level reset from unknown state
`timescale 1ps / 1ps

module tb_gate_reset;

  // Port widths of the synthesized cg_top
  localparam int AxilReqBits = 87;
  localparam int AxilRspBits = 41;
  localparam int AxiReqBits = 140;
  localparam int AxiRspBits = 9;

  // Control fields of the response and request words, counted from bit 0
  localparam int AxilRvalid = 0;
  localparam int AxilArready = 35;
  localparam int AxilBvalid = 36;
  localparam int AxilWready = 39;
  localparam int AxilAwready = 40;
  localparam int AxiBready = 0;
  localparam int AxiWvalid = 1;
  localparam int AxiAwvalid = 75;

  localparam int CorePeriod = 2444;
  localparam int AdcPeriod = 10 * CorePeriod;
  localparam int ResetCycles = 40;
  localparam int RunCycles = 400;

  logic                   clk_adc = 1'b0;
  logic                   clk_core = 1'b0;
  logic                   rst_adc_n = 1'b0;
  logic                   rst_core_n = 1'b0;
  logic [            7:0] adc_i = '0;
  logic [            7:0] adc_q = '0;
  logic [            1:0] event_in = '0;
  logic [AxilReqBits-1:0] s_axil_req = '0;
  logic [ AxiRspBits-1:0] m_axi_rsp = '0;
  wire  [            5:0] agc_gain;
  wire                    pps_out;
  wire  [AxilRspBits-1:0] s_axil_rsp;
  wire  [ AxiReqBits-1:0] m_axi_req;
  wire                    irq;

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

  always #(CorePeriod / 2) clk_core = !clk_core;
  always #(AdcPeriod / 2) clk_adc = !clk_adc;

  // Gather the control outputs
  wire [14:0] control = {
    agc_gain,
    pps_out,
    irq,
    s_axil_rsp[AxilAwready],
    s_axil_rsp[AxilWready],
    s_axil_rsp[AxilBvalid],
    s_axil_rsp[AxilArready],
    s_axil_rsp[AxilRvalid],
    m_axi_req[AxiAwvalid],
    m_axi_req[AxiWvalid],
    m_axi_req[AxiBready]
  };

  int unknown_cycles = 0;
  int cycle = 0;

  function automatic int unknown_bits(input logic [AxiReqBits-1:0] word, input int width);
    int count = 0;
    for (int i = 0; i < width; i++) begin
      if (word[i] !== 1'b0 && word[i] !== 1'b1) count++;
    end
    return count;
  endfunction

  initial begin
    $display("gate_reset: core reset held for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk_core);
    rst_adc_n  = 1'b1;
    rst_core_n = 1'b1;
    $display("gate_reset: resets released, watching %0d cycles", RunCycles);

    // Check the outputs once the reset bridge has let go
    repeat (RunCycles) begin
      @(negedge clk_core);
      cycle++;
      // Icarus reports $isunknown true on some concatenations of known nets, so the check
      // reduces with XOR, which gives X for any unknown bit.
      if ((^control) === 1'bx) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          $display("gate_reset: cycle %0d control outputs %b", cycle, control);
        end
      end
      if (cycle % 100 == 0) begin
        $display("gate_reset: %0d cycles, %0d with an unknown control output", cycle,
                 unknown_cycles);
      end
    end

    // Report the data outputs too, which may stay unknown until written
    $display("gate_reset: unknown data bits, host response %0d of %0d, memory request %0d of %0d",
             unknown_bits(AxiReqBits'(s_axil_rsp), AxilRspBits), AxilRspBits,
             unknown_bits(m_axi_req, AxiReqBits), AxiReqBits);
    if (unknown_cycles == 0) begin
      $display("gate_reset: PASS");
    end else begin
      $display("gate_reset: FAIL, %0d cycles with an unknown control output", unknown_cycles);
    end
    $finish;
  end

endmodule
