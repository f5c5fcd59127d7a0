// Sample FIFO harness

module cg_fv_fifo #(
    parameter int Depth = 4,
    parameter int SeqWidth = 3,
    parameter int GenWidth = 2,
    parameter int MinRatio = 2
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic push_i,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic pop_i
);

  typedef struct packed {
    logic [GenWidth-1:0] gen;
    logic [SeqWidth-1:0] seq;
  } item_t;

  logic both_rst_n;
  logic wr_valid;
  item_t wr_item;
  logic wr_ready;
  logic wr_full;
  logic rd_valid;
  item_t rd_item;
  logic pop;
  logic rd_side_rst_n;

  logic fresh_q;
  logic [GenWidth-1:0] gen_q;
  logic [SeqWidth-1:0] seq_q;

  logic have_q;
  logic [GenWidth-1:0] rd_gen_q;
  logic [SeqWidth-1:0] rd_next_q;
  logic same_gen;
  logic in_order;

  // Tag each sample with its generation and number
  // A reset of either side empties the FIFO, so the next write starts a new generation at zero.
  assign both_rst_n = wr_rst_n & rd_rst_n;
  assign wr_valid = push_i;
  assign wr_item = '{gen: fresh_q ? gen_q + 1'b1 : gen_q, seq: seq_q};

  always_ff @(posedge wr_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      fresh_q <= 1'b1;
      seq_q   <= '0;
    end else if (wr_valid && wr_ready) begin
      fresh_q <= 1'b0;
      seq_q   <= seq_q + 1'b1;
    end
  end

  // Keep the generation through resets
  always_ff @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      gen_q <= wr_item.gen;
    end
  end

  cg_async_fifo #(
      .data_t(item_t),
      .Depth (Depth)
  ) u_fifo (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_item),
      .wr_ready_o(wr_ready),
      .wr_full_o (wr_full),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_item),
      .rd_ready_i(pop_i)
  );

  // Follow the samples on the read side
  assign pop = rd_valid && pop_i;
  assign same_gen = have_q && rd_item.gen == rd_gen_q;
  assign in_order = same_gen ? rd_item.seq == rd_next_q : rd_item.seq == '0;

  // Restart with the read side of the FIFO, which a reset of either side reaches
  assign rd_side_rst_n = u_fifo.rd_side_rst_n;

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      have_q    <= 1'b0;
      rd_gen_q  <= '0;
      rd_next_q <= '0;
    end else if (pop) begin
      have_q    <= 1'b1;
      rd_gen_q  <= rd_item.gen;
      rd_next_q <= rd_item.seq + 1'b1;
    end
  end

`ifdef FORMAL
  // Count the read clock edges between two write clock edges
  // The core clock runs ten times faster than the ADC clock, and the reset bridges rely on the
  // read side seeing a write reset before the writer leaves it, so the proof keeps a minimum
  // ratio rather than letting the read clock stop.
  logic wr_toggle_q = 1'b0;
  logic toggle_seen_q = 1'b0;
  logic [2:0] rd_edges_q = '0;

  always_ff @(posedge wr_clk) begin
    wr_toggle_q <= ~wr_toggle_q;
  end

  always_ff @(posedge rd_clk) begin
    toggle_seen_q <= wr_toggle_q;
    if (wr_toggle_q != toggle_seen_q) begin
      rd_edges_q <= 3'd1;
    end else if (rd_edges_q != 3'd7) begin
      rd_edges_q <= rd_edges_q + 1'b1;
    end
  end

  // Hold both sides in reset until the first write clock
  logic started_q = 1'b0;

  always_ff @(posedge wr_clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!wr_rst_n && !rd_rst_n);
    end
  end

  assume property (@(posedge wr_clk) !started_q ||
                   (toggle_seen_q == wr_toggle_q && rd_edges_q >= 3'(MinRatio)));

  // Read every sample once and in order
  assert property (@(posedge rd_clk) !rd_rst_n || !pop || in_order);

  // Refuse writes while full
  assert property (@(posedge wr_clk) !wr_full || !wr_ready);
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Read every sample once and in order
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) pop |-> in_order)
  else $error("sample gen %0d seq %0d read, expected gen %0d seq %0d", rd_item.gen, rd_item.seq,
              rd_gen_q, rd_next_q);

  // Refuse writes while full
  assert property (@(posedge wr_clk) disable iff (!both_rst_n) wr_full |-> !wr_ready)
  else $error("FIFO full and ready");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
