// Pilot accumulators

module cg_engine_acc_pilot #(
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int TapCount = cg_engine_pkg::PilotTaps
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

  cg_engine_acc_bank #(
      .TapCount(TapCount)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .select_i     (select_i),
      .run_i        (run_i),
      .clear_i      (clear_i),
      .keep_i       (keep_i),
      .add_i        (add_i),
      .saturated_o  (saturated_o),
      .read_select_i(read_select_i),
      .dump_o       (dump_o)
  );

endmodule
