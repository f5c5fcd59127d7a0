// Accumulator bank

module cg_engine_acc_bank #(
    parameter  int TapCount = cg_pkg::NumTaps,
    localparam int NumSlots = cg_pkg::NumSlots
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                    [NumSlots-1:0] select_i,
    input  logic                                   run_i,
    input  logic                                   clear_i,
    input  logic                                   keep_i,
    input  cg_engine_pkg::cg_wipe_t [TapCount-1:0] add_i,
    output logic                    [NumSlots-1:0] saturated_o,
    input  logic                    [NumSlots-1:0] read_select_i,
    output cg_pkg::cg_acc_t         [TapCount-1:0] dump_o
);

  logic [TapCount-1:0] clamp;
  logic [NumSlots-1:0] saturated_q;

  // One lane per tap keeps every array under the macro limit
  for (genvar tap = 0; tap < TapCount; tap++) begin : g_lane
    cg_engine_acc_lane u_lane (
        .clk          (clk),
        .select_i     (select_i),
        .clear_i      (clear_i),
        .keep_i       (keep_i),
        .add_i        (add_i[tap]),
        .clamp_o      (clamp[tap]),
        .read_select_i(read_select_i),
        .dump_o       (dump_o[tap])
    );
  end

  // Track saturation over the integration
  // Each bank flags its own taps and the engine ORs the banks, which gives the same flag as one
  // bank over every tap. An idle slot adds nothing to accumulators that may never have been
  // written, so its flag moves only when the slot runs or clears.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else if (run_i || clear_i) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (select_i[slot]) begin
          saturated_q[slot] <= (saturated_q[slot] && !clear_i) || |clamp;
        end
      end
    end
  end

  assign saturated_o = saturated_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Write at most one slot per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select_i))
  else $error("accumulator select %b is not one-hot", select_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
