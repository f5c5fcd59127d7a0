// Small queue in flops

module cg_acq_queue #(
    parameter  type         item_t     = logic,
    parameter  int unsigned Depth      = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear_i,
    input  logic                   push_i,
    input  item_t                  item_i,
    input  logic                   pop_i,
    output logic                   full_o,
    output logic                   valid_o,
    output item_t                  item_o,
    output logic  [CountWidth-1:0] count_o
);

  item_t [     Depth-1:0] items_q;
  logic  [IndexWidth-1:0] head_q;
  logic  [IndexWidth-1:0] tail_q;
  logic  [CountWidth-1:0] count_q;

  function automatic logic [IndexWidth-1:0] advance(logic [IndexWidth-1:0] index);
    return index == IndexWidth'(Depth - 1) ? '0 : index + 1'b1;
  endfunction

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= advance(tail_q);
      end
      if (pop_i) begin
        head_q <= advance(head_q);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      items_q[tail_q] <= item_i;
    end
  end

  assign full_o  = count_q == CountWidth'(Depth);
  assign valid_o = count_q != '0;
  assign item_o  = items_q[head_q];
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never push into a full queue or pop an empty one
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o || pop_i)
  else $error("cg_acq_queue: push into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> valid_o)
  else $error("cg_acq_queue: pop from an empty queue");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
