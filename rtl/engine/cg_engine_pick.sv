// Slot array read

module cg_engine_pick #(
    parameter type item_t = logic,
    parameter int  Count  = cg_pkg::NumSlots
) (
    input  item_t [Count-1:0] items_i,
    input  logic  [Count-1:0] select_i,
    output item_t             item_o
);

  localparam int ItemWidth = $bits(item_t);

  logic [ItemWidth-1:0] merged;

  // Merge the selected row
  // The select is one-hot or empty, so the rows are ORed without a priority and an empty select
  // reads zero.
  always_comb begin
    merged = '0;
    for (int entry = 0; entry < Count; entry++) begin
      merged = merged | (items_i[entry] & {ItemWidth{select_i[entry]}});
    end
  end

  assign item_o = item_t'(merged);

endmodule
