// Slot array read

module cg_engine_pick #(
    parameter type item_t = logic,
    parameter int Count = cg_pkg::NumSlots,
    localparam int IndexWidth = $clog2(Count)
) (
    input  item_t [     Count-1:0] items_i,
    input  logic  [IndexWidth-1:0] index_i,
    output item_t                  item_o
);

  localparam int PadCount = 2 ** IndexWidth;

  item_t [PadCount-1:0] padded;

  // Pad the array to the index range so that unused indices read zero
  always_comb begin
    padded = '0;
    padded[Count-1:0] = items_i;
  end

  assign item_o = padded[index_i];

endmodule
