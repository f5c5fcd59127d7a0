// Small synchronous FIFO

module cg_rec_fifo #(
    parameter type item_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push_i,
    input  item_t item_i,
    input  logic  pop_i,
    output item_t item_o,
    output logic  empty_o,
    output logic  full_o
);

  item_t                  items_q [Depth];
  logic  [IndexWidth-1:0] head_q;
  logic  [IndexWidth-1:0] tail_q;
  logic  [CountWidth-1:0] count_q;

  // Step an index around the array
  function automatic logic [IndexWidth-1:0] step(input logic [IndexWidth-1:0] index);
    return (index == IndexWidth'(Depth - 1)) ? '0 : index + 1'b1;
  endfunction

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= step(tail_q);
      end
      if (pop_i) begin
        head_q <= step(head_q);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // Store the items
  // Entries are qualified by the count, so the array has no reset.
  always_ff @(posedge clk) begin
    if (push_i) begin
      items_q[tail_q] <= item_i;
    end
  end

  assign item_o  = items_q[head_q];
  assign empty_o = count_q == '0;
  assign full_o  = count_q == CountWidth'(Depth);

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never push a full FIFO or pop an empty one
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o)
  else $error("push into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o)
  else $error("pop from an empty FIFO");

  // Keep the count within the depth
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth))
  else $error("FIFO count beyond its depth");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
