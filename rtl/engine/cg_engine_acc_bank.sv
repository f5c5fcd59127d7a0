// Accumulator bank

module cg_engine_acc_bank #(
    localparam int NumSlots  = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int NumTaps   = cg_pkg::NumTaps
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    valid_i,
    input  logic                    [SlotWidth-1:0] slot_i,
    input  logic                                    run_i,
    input  logic                                    clear_i,
    input  logic                                    keep_i,
    input  cg_engine_pkg::cg_wipe_t [  NumTaps-1:0] add_i,
    output logic                    [ NumSlots-1:0] saturated_o,
    input  logic                    [SlotWidth-1:0] read_slot_i,
    output cg_pkg::cg_acc_t         [  NumTaps-1:0] dump_o
);

  logic [NumTaps-1:0] clamp;
  logic [NumSlots-1:0] saturated_q;
  logic saturated;

  // One lane per tap keeps every array under the macro limit
  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_lane
    cg_engine_acc_lane u_lane (
        .clk        (clk),
        .valid_i    (valid_i),
        .slot_i     (slot_i),
        .clear_i    (clear_i),
        .keep_i     (keep_i),
        .add_i      (add_i[tap]),
        .clamp_o    (clamp[tap]),
        .read_slot_i(read_slot_i),
        .dump_o     (dump_o[tap])
    );
  end

  // Track saturation over the integration
  // An idle slot adds nothing to accumulators that may never have been written, so its flag
  // moves only when the slot runs or clears.
  cg_engine_pick #(
      .item_t(logic)
  ) u_saturated_pick (
      .items_i(saturated_q),
      .index_i(slot_i),
      .item_o (saturated)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else if (valid_i && (run_i || clear_i)) begin
      saturated_q[slot_i] <= (saturated && !clear_i) || |clamp;
    end
  end

  assign saturated_o = saturated_q;

endmodule
