// Accumulators of one tap

module cg_engine_acc_lane #(
    localparam int NumSlots = cg_pkg::NumSlots
) (
    input  logic                                   clk,
    input  logic                    [NumSlots-1:0] select_i,
    input  logic                                   clear_i,
    input  logic                                   keep_i,
    input  cg_engine_pkg::cg_wipe_t                add_i,
    output logic                                   clamp_o,
    input  logic                    [NumSlots-1:0] read_select_i,
    output cg_pkg::cg_acc_t                        dump_o
);

  localparam int AccWidth = cg_pkg::AccWidth;
  localparam int SumWidth = AccWidth + 1;
  localparam logic signed [AccWidth-1:0] AccMax = {1'b0, {(AccWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth-1:0] AccMin = {1'b1, {(AccWidth - 1) {1'b0}}};

  cg_pkg::cg_acc_t [NumSlots-1:0] acc_q;
  cg_pkg::cg_acc_t [NumSlots-1:0] dump_q;
  cg_pkg::cg_acc_t acc_old;
  cg_pkg::cg_acc_t base;
  cg_pkg::cg_acc_t acc_new;
  logic signed [SumWidth-1:0] sum_i;
  logic signed [SumWidth-1:0] sum_q;
  logic clamp_i;
  logic clamp_q;

  // Restart the integration on a dump or a handoff
  cg_engine_pick #(
      .item_t(cg_pkg::cg_acc_t)
  ) u_acc_pick (
      .items_i (acc_q),
      .select_i(select_i),
      .item_o  (acc_old)
  );
  assign base = clear_i ? '0 : acc_old;

  // Add with saturation
  assign sum_i = SumWidth'(base.i) + SumWidth'(add_i.i);
  assign sum_q = SumWidth'(base.q) + SumWidth'(add_i.q);
  assign clamp_i = sum_i[SumWidth-1] != sum_i[SumWidth-2];
  assign clamp_q = sum_q[SumWidth-1] != sum_q[SumWidth-2];
  assign acc_new.i = clamp_i ? (sum_i[SumWidth-1] ? AccMin : AccMax) : sum_i[AccWidth-1:0];
  assign acc_new.q = clamp_q ? (sum_q[SumWidth-1] ? AccMin : AccMax) : sum_q[AccWidth-1:0];
  assign clamp_o = clamp_i || clamp_q;

  // Store the sum and keep the finished integration for the dump
  // The arrays hold data only, so they are not reset.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (select_i[slot]) begin
        acc_q[slot] <= acc_new;
        if (keep_i) begin
          dump_q[slot] <= acc_old;
        end
      end
    end
  end

  cg_engine_pick #(
      .item_t(cg_pkg::cg_acc_t)
  ) u_dump_pick (
      .items_i (dump_q),
      .select_i(read_select_i),
      .item_o  (dump_o)
  );

endmodule
