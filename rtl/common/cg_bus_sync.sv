// Request and acknowledge bus synchronizer

module cg_bus_sync #(
    parameter int               Width      = 6,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic [Width-1:0] src_data_i,
    input  logic             src_send_i,
    output logic             src_busy_o,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic [Width-1:0] dst_data_o
);

  logic             src_side_rst_n;
  logic             src_up_n;
  logic             dst_side_rst_n;
  logic             dst_up;

  logic             req_q;
  logic             ack_sync;
  logic             pending_q;
  logic [Width-1:0] data_q;
  logic             idle;
  logic             launch;

  logic             req_sync;
  logic             ack_q;
  logic [Width-1:0] out_q;

  // Bridge each reset into the other domain
  // The handshake of both sides restarts together after a reset of either side, so neither
  // side sees a toggle that the other did not make.
  cg_reset_sync u_src_bridge (
      .clk       (src_clk),
      .rst_n     (src_rst_n & dst_rst_n),
      .rst_sync_n(src_side_rst_n)
  );

  // Catch a source reset of any width in the destination clock
  cg_reset_sync u_dst_bridge (
      .clk       (dst_clk),
      .rst_n     (src_rst_n),
      .rst_sync_n(src_up_n)
  );

  // Assert the destination side reset on a destination clock edge
  // out_q keeps its value through a source reset, so its load enable must not change between
  // two edges. Only the destination reset itself, which also resets out_q, acts at once.
  cg_sync_2ff u_dst_bridge_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  (src_up_n),
      .q_o  (dst_side_rst_n)
  );

  // Watch the destination reset alone
  // A destination reset returns the output to its reset value, so the current source value is
  // sent again once the destination is back. A source reset leaves the output as it was.
  cg_reset_sync u_dst_watch (
      .clk       (src_clk),
      .rst_n     (dst_rst_n),
      .rst_sync_n(dst_up)
  );

  // Source side
  assign idle = req_q == ack_sync;
  assign launch = src_side_rst_n & idle & pending_q;
  assign src_busy_o = pending_q | ~idle;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= (pending_q & ~launch) | src_send_i | ~dst_up;
    end
  end

  // Keep the word out of reset
  // A source reset must not change the word while the destination may be sampling it. The
  // destination loads it only after a launch, so its value before the first launch is unused.
  always_ff @(posedge src_clk) begin
    if (launch) begin
      data_q <= src_data_i;
    end
  end

  always_ff @(posedge src_clk or negedge src_side_rst_n) begin
    if (!src_side_rst_n) begin
      req_q <= 1'b0;
    end else if (launch) begin
      req_q <= ~req_q;
    end
  end

  cg_sync_2ff u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_side_rst_n),
      .d_i  (ack_q),
      .q_o  (ack_sync)
  );

  // Destination side
  cg_sync_2ff u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_side_rst_n),
      .d_i  (req_q),
      .q_o  (req_sync)
  );

  always_ff @(posedge dst_clk or negedge dst_side_rst_n) begin
    if (!dst_side_rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= req_sync;
    end
  end

  // Load the word when the request toggles
  // data_q has been stable for the two synchronizer cycles, so it is sampled directly. A source
  // reset can clear req_q before the bridged reset lands here, and the load it causes repeats the
  // last launched word, which no source reset changes.
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      out_q <= ResetValue;
    end else if (req_sync != ack_q) begin
      out_q <= data_q;
    end
  end

  assign dst_data_o = out_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold the word while it crosses
  assert property (@(posedge src_clk) disable iff (!src_side_rst_n) !idle |=> $stable(data_q))
  else $error("bus word changed while crossing");

  // Launch only when the previous word has been acknowledged
  assert property (@(posedge src_clk) disable iff (!src_side_rst_n) launch |-> idle)
  else $error("bus word launched before acknowledge");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
