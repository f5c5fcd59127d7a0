// Dump buffer testbench wrapper

module tb_rec_dump_buf
  import cg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            push,
    input  logic [$bits(cg_rec_dump_t)-1:0] item_in,
    input  logic                            pop,
    output logic [$bits(cg_rec_dump_t)-1:0] item_out,
    output logic                            empty,
    output logic                            full
);

  cg_rec_dump_t head;

  // Push only into a buffer with room, as the record writer does
  cg_rec_dump_buf #(
      .item_t(cg_rec_dump_t)
  ) u_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push && !full),
      .item_i (cg_rec_dump_t'(item_in)),
      .pop_i  (pop),
      .item_o (head),
      .empty_o(empty),
      .full_o (full)
  );

  assign item_out = head;

endmodule
