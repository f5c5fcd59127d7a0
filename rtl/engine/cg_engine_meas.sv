// Measurement latches

module cg_engine_meas #(
    localparam int NumSlots  = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth
) (
    input  logic                             clk,
    input  logic                             write_i,
    input  logic                             write_bank_i,
    input  logic             [SlotWidth-1:0] write_slot_i,
    input  cg_pkg::cg_meas_t                 write_data_i,
    input  logic                             read_bank_i,
    input  logic             [SlotWidth-1:0] read_slot_i,
    output cg_pkg::cg_meas_t                 read_data_o
);

  cg_pkg::cg_meas_t [NumSlots-1:0] bank0_q;
  cg_pkg::cg_meas_t [NumSlots-1:0] bank1_q;
  cg_pkg::cg_meas_t bank0_data;
  cg_pkg::cg_meas_t bank1_data;

  // Fill the bank of the epoch
  // The host reads a latch only after the timebase has marked its bank full, so the banks are
  // not reset.
  always_ff @(posedge clk) begin
    if (write_i && !write_bank_i) begin
      bank0_q[write_slot_i] <= write_data_i;
    end
    if (write_i && write_bank_i) begin
      bank1_q[write_slot_i] <= write_data_i;
    end
  end

  cg_engine_pick #(
      .item_t(cg_pkg::cg_meas_t)
  ) u_bank0_pick (
      .items_i (bank0_q),
      .select_i(cg_engine_pkg::slot_select(read_slot_i)),
      .item_o  (bank0_data)
  );

  cg_engine_pick #(
      .item_t(cg_pkg::cg_meas_t)
  ) u_bank1_pick (
      .items_i (bank1_q),
      .select_i(cg_engine_pkg::slot_select(read_slot_i)),
      .item_o  (bank1_data)
  );

  assign read_data_o = read_bank_i ? bank1_data : bank0_data;

endmodule
