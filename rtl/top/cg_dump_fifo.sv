// Dump queue

module cg_dump_fifo #(
    parameter type item_t = cg_pkg::cg_dump_t,
    parameter int  Depth  = 4
) (
    input  logic  clk,
    input  logic  rst_n,
    input  item_t in_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    output item_t out_o,
    output logic  out_valid_o,
    input  logic  out_ready_i
);

  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);

  item_t [Depth-1:0] items_q;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = count_q != CountWidth'(Depth);
  assign out_valid_o = count_q != '0;
  assign out_o = items_q[head_q];
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q == PtrWidth'(Depth - 1) ? '0 : tail_q + PtrWidth'(1);
      end
      if (pop) begin
        head_q <= head_q == PtrWidth'(Depth - 1) ? '0 : head_q + PtrWidth'(1);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Store the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_q <= '0;
    end else if (push) begin
      items_q[tail_q] <= in_i;
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Hold the head until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("dump queue head changed before it was taken");

  // Keep the count within the depth
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth))
  else $error("dump queue overflow");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
