// Asynchronous FIFO with gray-coded pointers

module cg_async_fifo #(
    parameter type data_t = logic [15:0],
    parameter int  Depth  = 16
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic wr_valid_i,
    input data_t wr_data_i,
    output logic wr_ready_o,
    output logic wr_full_o,
    input logic rd_clk,
    input logic rd_rst_n,
    output logic rd_valid_o,
    output data_t rd_data_o,
    output logic [$clog2(Depth):0] rd_count_o,
    input logic rd_ready_i
);

  localparam int AddrWidth = $clog2(Depth);
  localparam int PtrWidth = AddrWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  logic  wr_side_rst_n;
  logic  wr_up_n;
  logic  rd_side_rst_n;

  ptr_t  wr_bin_q;
  ptr_t  wr_gray_q;
  ptr_t  wr_gray_sync;
  ptr_t  wr_gray_seen_q;
  ptr_t  wr_bin_seen;
  ptr_t  wr_bin_next;
  logic  wr_en;

  ptr_t  rd_bin_q;
  ptr_t  rd_gray_q;
  ptr_t  rd_gray_sync;
  ptr_t  rd_bin_next;
  logic  rd_en;

  logic  full;
  logic  empty;

  data_t mem_q          [Depth];

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int bit_index = PtrWidth - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Bridge each reset into the other domain
  // Both pointer sets are held in reset while either side is, so a reset of one side empties
  // the FIFO from both sides and the pointers restart together.
  cg_reset_sync u_wr_bridge (
      .clk       (wr_clk),
      .rst_n     (wr_rst_n & rd_rst_n),
      .rst_sync_n(wr_side_rst_n)
  );

  // Catch a write reset of any width in the read clock
  cg_reset_sync u_rd_bridge (
      .clk       (rd_clk),
      .rst_n     (wr_rst_n),
      .rst_sync_n(wr_up_n)
  );

  // Assert the read side reset on a read clock edge
  // The reader pops in the same cycle as it sees valid, so a write reset must not drop
  // rd_valid_o or move the read pointer between two edges. Only the read reset itself, which
  // also resets the reader, acts at once.
  cg_sync_2ff u_rd_bridge_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d_i  (wr_up_n),
      .q_o  (rd_side_rst_n)
  );

  // Write side
  assign full = wr_gray_q == {~rd_gray_sync[PtrWidth-1-:2], rd_gray_sync[PtrWidth-3:0]};
  assign wr_full_o = full;
  assign wr_ready_o = wr_side_rst_n & ~full;
  assign wr_en = wr_valid_i & wr_ready_o;
  assign wr_bin_next = wr_bin_q + PtrWidth'(1);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_en) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= bin_to_gray(wr_bin_next);
    end
  end

  // Store the entry
  always_ff @(posedge wr_clk) begin
    if (wr_en) begin
      mem_q[wr_bin_q[AddrWidth-1:0]] <= wr_data_i;
    end
  end

  cg_sync_2ff #(
      .Width(PtrWidth)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d_i  (rd_gray_q),
      .q_o  (rd_gray_sync)
  );

  // Read side
  assign empty = rd_gray_q == wr_gray_seen_q;
  assign rd_valid_o = rd_side_rst_n & ~empty;
  assign rd_en = rd_valid_o & rd_ready_i;
  assign rd_bin_next = rd_bin_q + PtrWidth'(1);
  assign rd_data_o = mem_q[rd_bin_q[AddrWidth-1:0]];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_en) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin_to_gray(rd_bin_next);
    end
  end

  cg_sync_2ff #(
      .Width(PtrWidth)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d_i  (wr_gray_q),
      .q_o  (wr_gray_sync)
  );

  // Count the entries the read side shows
  assign wr_bin_seen = gray_to_bin(wr_gray_seen_q);
  assign rd_count_o  = wr_bin_seen - rd_bin_q;

  // Delay the write pointer one cycle behind the write reset
  // A write reset clears the write pointer at once, and that jump can reach the read side
  // through its synchronizer one cycle before the bridged reset does. With one more stage the
  // pointer is never seen before the reset, so no stale entry is popped.
  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      wr_gray_seen_q <= '0;
    end else begin
      wr_gray_seen_q <= wr_gray_sync;
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  initial begin
    assert (Depth >= 4 && (1 << AddrWidth) == Depth)
    else $fatal(1, "cg_async_fifo depth must be a power of two");
  end

  // Never write full or read empty
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_en |-> !full)
  else $error("FIFO written while full");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_en |-> !empty)
  else $error("FIFO read while empty");

  // Move each gray pointer by at most one bit per cycle
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("write gray pointer changed more than one bit");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("read gray pointer changed more than one bit");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) $countones(
      wr_gray_seen_q ^ $past(wr_gray_seen_q)
  ) <= 1)
  else $error("write gray pointer seen by the reader changed more than one bit");

  // Keep the gray pointers in step with the binary ones
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_gray_q == bin_to_gray(
      wr_bin_q
  ))
  else $error("write pointers disagree");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_gray_q == bin_to_gray(
      rd_bin_q
  ))
  else $error("read pointers disagree");

  // Show no more entries than the FIFO holds, and empty exactly at a count of 0
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_count_o <= PtrWidth'(Depth))
  else $error("read side shows more entries than the depth");

  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) empty == (rd_count_o == '0))
  else $error("read count disagrees with empty");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
