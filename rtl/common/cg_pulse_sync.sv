// Toggle pulse synchronizer

module cg_pulse_sync (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse_i,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse_o
);

  logic src_side_rst_n;
  logic dst_side_rst_n;
  logic toggle_q;
  logic toggle_sync;
  logic seen_q;
  logic pulse_q;

  // Bridge each reset into the other domain
  // Both sides restart from the same toggle value, so a reset of one side alone gives no
  // false pulse on the other.
  cg_reset_sync u_src_bridge (
      .clk       (src_clk),
      .rst_n     (src_rst_n & dst_rst_n),
      .rst_sync_n(src_side_rst_n)
  );

  cg_reset_sync u_dst_bridge (
      .clk       (dst_clk),
      .rst_n     (src_rst_n & dst_rst_n),
      .rst_sync_n(dst_side_rst_n)
  );

  // Toggle on every source pulse
  always_ff @(posedge src_clk or negedge src_side_rst_n) begin
    if (!src_side_rst_n) begin
      toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      toggle_q <= ~toggle_q;
    end
  end

  cg_sync_2ff u_toggle_sync (
      .clk  (dst_clk),
      .rst_n(dst_side_rst_n),
      .d_i  (toggle_q),
      .q_o  (toggle_sync)
  );

  // Pulse on every change
  // The pulse leaves from a flop. A reset of either side clears the synchronizer and the seen
  // flop at slightly different times, and their XOR would glitch high while the reset is
  // asserted, which an unreset sticky flag downstream could take for an event.
  always_ff @(posedge dst_clk or negedge dst_side_rst_n) begin
    if (!dst_side_rst_n) begin
      seen_q  <= 1'b0;
      pulse_q <= 1'b0;
    end else begin
      seen_q  <= toggle_sync;
      pulse_q <= toggle_sync ^ seen_q;
    end
  end

  assign dst_pulse_o = pulse_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Change the toggle only for a source pulse
  assert property (@(posedge src_clk) disable iff (!src_side_rst_n) $changed(
      toggle_q
  ) |-> $past(
      src_pulse_i
  ))
  else $error("toggle changed without a source pulse");

  // Pulse one cycle after each change of the synchronized toggle
  assert property (@(posedge dst_clk) disable iff (!dst_side_rst_n) dst_pulse_o == $past(
      toggle_sync ^ seen_q
  ))
  else $error("pulse not registered from the toggle change");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
