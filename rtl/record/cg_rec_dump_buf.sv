// Dump record buffer

module cg_rec_dump_buf #(
    parameter type item_t = cg_pkg::cg_rec_dump_t,
    parameter int unsigned Depth = cg_pkg::NumChannels,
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

  localparam int unsigned ItemWidth = $bits(item_t);
  localparam int unsigned MacroDepth = 64;

  logic [IndexWidth-1:0] write_index_q;
  logic [IndexWidth-1:0] read_index_q;
  logic [CountWidth-1:0] count_q;
  logic head_valid_q;
  logic reading_q;
  item_t head_q;

  logic push;
  logic pop;
  logic read;
  logic ram_req;
  logic [IndexWidth-1:0] ram_addr;
  logic [ItemWidth-1:0] ram_rdata;

  // Step an index around the buffer
  function automatic logic [IndexWidth-1:0] step(input logic [IndexWidth-1:0] index);
    return (index == IndexWidth'(Depth - 1)) ? '0 : index + 1'b1;
  endfunction

  if (Depth > MacroDepth) begin : gen_depth_fault
    $error("cg_rec_dump_buf: %0d records exceed one macro row of %0d", Depth, MacroDepth);
  end

  // Give the write the port in the cycle its dump passes
  // A whole record is one RAM word, so a write takes one cycle and the dump stream is never
  // held. The head is read in a cycle without a write.
  assign push = push_i && !full_o;
  assign pop = pop_i && head_valid_q;
  assign read = !push && !head_valid_q && !reading_q && count_q != '0;

  assign ram_req = push || read;
  assign ram_addr = push ? write_index_q : read_index_q;

  cg_ram_sp #(
      .Depth     (Depth),
      .Width     (ItemWidth),
      .MacroDepth(MacroDepth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (ram_req),
      .we_i   (push),
      .addr_i (ram_addr),
      .wdata_i(item_i),
      .rdata_o(ram_rdata)
  );

  // Move the pointers
  // A record keeps its place until it is popped, so the buffer holds exactly Depth records.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else begin
      if (push) begin
        write_index_q <= step(write_index_q);
      end
      if (pop) begin
        read_index_q <= step(read_index_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Load the oldest record into the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      reading_q <= read;
      if (reading_q) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // The head is qualified by its valid bit, so it has no reset.
  always_ff @(posedge clk) begin
    if (reading_q) begin
      head_q <= item_t'(ram_rdata);
    end
  end

  assign item_o  = head_q;
  assign empty_o = !head_valid_q;
  assign full_o  = count_q == CountWidth'(Depth);

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Keep a reference copy of every record and its arrival number
  logic [31:0] arrival_q;
  logic [31:0] departure_q;
  item_t shadow_q[Depth];
  logic [31:0] shadow_arrival_q[Depth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q   <= '0;
      departure_q <= '0;
    end else begin
      if (push) begin
        arrival_q <= arrival_q + 1'b1;
      end
      if (pop) begin
        departure_q <= departure_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_q[write_index_q]         <= item_i;
      shadow_arrival_q[write_index_q] <= arrival_q;
    end
  end

  // Never write into a full buffer or pop an empty head
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o)
  else $error("dump buffer: record pushed into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_valid_q)
  else $error("dump buffer: pop without a head record");

  // Keep the count within the depth and equal to the records in flight
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth))
  else $error("dump buffer: count %0d beyond the depth", count_q);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) == arrival_q - departure_q)
  else $error("dump buffer: count %0d differs from the records pushed and popped", count_q);

  // Read back each record unchanged, and in arrival order
  assert property (@(posedge clk) disable iff (!rst_n)
                   reading_q |-> ram_rdata == ItemWidth'(shadow_q[read_index_q]))
  else $error("dump buffer: record %0d read back changed", read_index_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   pop |-> shadow_arrival_q[read_index_q] == departure_q)
  else $error("dump buffer: record %0d leaves out of order", read_index_q);

  // Hold a head only for a record still in the buffer
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q |-> count_q != '0)
  else $error("dump buffer: head without a record");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
