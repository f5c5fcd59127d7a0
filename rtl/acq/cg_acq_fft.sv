// Streaming 8192-point FFT

module cg_acq_fft #(
    localparam int unsigned InWidth       = cg_acq_pkg::FftInWidth,
    localparam int unsigned OutWidth      = cg_acq_pkg::FftOutWidth,
    localparam int unsigned PositionWidth = cg_acq_pkg::FftLog
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     valid_i,
    output logic                     ready_o,
    input  logic                     inverse_i,
    input  logic [      InWidth-1:0] re_i,
    input  logic [      InWidth-1:0] im_i,
    output logic                     valid_o,
    output logic                     inverse_o,
    output logic [PositionWidth-1:0] bin_o,
    output logic [     OutWidth-1:0] re_o,
    output logic [     OutWidth-1:0] im_o
);

  import cg_acq_pkg::*;

  localparam int unsigned CountWidth = PositionWidth + 2;
  localparam int unsigned Lead = 4 * FftPoints - FftLatency;
  localparam int unsigned IdleLimit = 8;
  localparam int unsigned IdleWidth = $clog2(IdleLimit);
  localparam logic [CountWidth:0] PendingLimit = (CountWidth + 1)'(3 * FftPoints);

  logic [   FftStages:0][2*FftMaxWidth-1:0] link;
  logic [   FftStages:0]                    link_inverse;
  logic                                     step;
  logic                                     drain;
  logic                                     restart;
  logic                                     waiting;
  logic [ IdleWidth-1:0]                    idle_q;
  logic                                     dummy_q;
  logic [CountWidth-1:0]                    in_count_q;
  logic [CountWidth-1:0]                    out_count_q;
  logic [           3:0]                    frame_real_q;
  logic [  CountWidth:0]                    pending_q;
  logic                                     out_real;

  // Flush with zeros once the input has waited at a frame boundary for
  // IdleLimit cycles. A source that is only a few cycles late with its next
  // frame thus costs no flush frame. The positions restart as soon as no
  // real sample is left inside, so the next frame need not wait for the end
  // of the flush frame.
  assign waiting = pending_q != '0 && !valid_i && in_count_q[PositionWidth-1:0] == '0 && !dummy_q;
  assign restart = pending_q == '0 && dummy_q;
  assign drain = pending_q != '0 && (dummy_q || (waiting && idle_q == IdleWidth'(IdleLimit - 1)));
  assign step = (valid_i && ready_o) || drain;
  assign ready_o = !dummy_q;

  // Count the cycles spent waiting for the next frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (!waiting) begin
      idle_q <= '0;
    end else if (idle_q != IdleWidth'(IdleLimit - 1)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Count input and output positions and mark the real frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= '0;
      out_count_q <= CountWidth'(Lead);
      frame_real_q <= '0;
      dummy_q <= 1'b0;
      pending_q <= '0;
    end else begin
      if (restart) begin
        in_count_q <= '0;
        out_count_q <= CountWidth'(Lead);
        frame_real_q <= '0;
        dummy_q <= 1'b0;
      end else if (step) begin
        in_count_q  <= in_count_q + 1'b1;
        out_count_q <= out_count_q + 1'b1;
        if (in_count_q[PositionWidth-1:0] == '0) begin
          frame_real_q[in_count_q[PositionWidth+:2]] <= !drain;
          dummy_q <= drain;
        end else if (in_count_q[PositionWidth-1:0] == '1) begin
          dummy_q <= 1'b0;
        end
      end
      pending_q <= pending_q + (CountWidth + 1)'(valid_i && ready_o) - (CountWidth + 1)'(valid_o);
    end
  end

  assign link[0] = drain ? '0 : (2 * FftMaxWidth)'({re_i, im_i});
  assign link_inverse[0] = inverse_i && !drain;

  // Chain the butterflies and twiddle multipliers
  for (genvar s = 0; s < FftStages; s++) begin : gen_stage
    localparam int unsigned StageIn = FftStageWidth[s];
    localparam int unsigned StageOut = FftStageWidth[s+1];
    localparam int unsigned Start = (FftPoints - fft_stage_latency(s) % FftPoints) % FftPoints;

    logic [2*StageOut-1:0] butterfly_out;
    logic                  butterfly_inverse;

    cg_acq_fft_bf #(
        .Delay        (fft_delay(s)),
        .InWidth      (StageIn),
        .OutWidth     (StageOut),
        .Shift        (FftStageShift[s]),
        .Rotate       (s % 2 == 1),
        .StartPosition(Start)
    ) u_butterfly (
        .clk      (clk),
        .rst_n    (rst_n),
        .step_i   (step),
        .restart_i(restart),
        .inverse_i(link_inverse[s]),
        .data_i   (link[s][2*StageIn-1:0]),
        .inverse_o(butterfly_inverse),
        .data_o   (butterfly_out)
    );

    if (FftTwiddleAfter[s]) begin : gen_twiddle
      logic [2*StageOut-1:0] twiddle_out;

      cg_acq_fft_twiddle #(
          .Span         (4 * fft_delay(s)),
          .InWidth      (StageOut),
          .OutWidth     (StageOut),
          .Shift        (FftTwiddleShift),
          .StartPosition((Start + FftPoints - fft_delay(s) - FftButterflyLatency) % FftPoints)
      ) u_twiddle (
          .clk      (clk),
          .rst_n    (rst_n),
          .step_i   (step),
          .restart_i(restart),
          .inverse_i(butterfly_inverse),
          .data_i   (butterfly_out),
          .inverse_o(link_inverse[s+1]),
          .data_o   (twiddle_out)
      );

      assign link[s+1] = (2 * FftMaxWidth)'(twiddle_out);
    end else begin : gen_direct
      assign link[s+1] = (2 * FftMaxWidth)'(butterfly_out);
      assign link_inverse[s+1] = butterfly_inverse;
    end
  end

  // Name the bin of each output in bit-reversed order
  always_comb begin
    for (int b = 0; b < PositionWidth; b++) begin
      bin_o[b] = out_count_q[PositionWidth-1-b];
    end
  end

  assign out_real = frame_real_q[out_count_q[PositionWidth+:2]];
  assign valid_o = step && out_real;
  assign inverse_o = link_inverse[FftStages];
  assign re_o = link[FftStages][2*OutWidth-1:OutWidth];
  assign im_o = link[FftStages][OutWidth-1:0];

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Known controls
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid_i, inverse_i}))
  else $error("cg_acq_fft: unknown input control");

  // Never take an input during a flush
  assert property (@(posedge clk) disable iff (!rst_n) dummy_q |-> !(step && !drain))
  else $error("cg_acq_fft: input taken during a flush");

  // Restart only with nothing real inside
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !valid_o && pending_q == '0)
  else $error("cg_acq_fft: restart with samples inside");

  // At most three frames in flight
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= PendingLimit)
  else $error("cg_acq_fft: %0d samples pending", pending_q);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
