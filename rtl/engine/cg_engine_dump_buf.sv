// Dump buffer

module cg_engine_dump_buf #(
    localparam int NumSlots  = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         claim_valid_i,
    input  logic                         [SlotWidth-1:0] claim_slot_i,
    output logic                                         claim_ok_o,
    input  logic                                         meta_valid_i,
    input  logic                         [SlotWidth-1:0] meta_slot_i,
    input  cg_engine_pkg::cg_dump_meta_t                 meta_i,
    input  logic                                         push_valid_i,
    input  logic                         [SlotWidth-1:0] push_slot_i,
    output logic                                         head_valid_o,
    output logic                         [SlotWidth-1:0] head_slot_o,
    output cg_engine_pkg::cg_dump_meta_t                 head_meta_o,
    input  logic                                         pop_i
);

  localparam int CountWidth = $clog2(NumSlots + 1);
  localparam logic [SlotWidth-1:0] LastEntry = SlotWidth'(NumSlots - 1);

  cg_engine_pkg::cg_dump_meta_t [NumSlots-1:0] slot_meta_q;
  logic [NumSlots-1:0] occupied_q;
  logic [NumSlots-1:0][SlotWidth-1:0] order_q;
  logic claim_occupied;
  logic [SlotWidth-1:0] read_ptr_q;
  logic [SlotWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic pop;

  assign pop = pop_i && head_valid_o;

  // Accept a dump into a free entry
  // An entry that is taken in this cycle counts as free.
  cg_engine_pick #(
      .item_t(logic)
  ) u_occupied_pick (
      .items_i (occupied_q),
      .select_i(cg_engine_pkg::slot_select(claim_slot_i)),
      .item_o  (claim_occupied)
  );

  assign claim_ok_o = !claim_occupied || (pop && head_slot_o == claim_slot_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
    end else begin
      if (pop) begin
        occupied_q[head_slot_o] <= 1'b0;
      end
      if (claim_valid_i && claim_ok_o) begin
        occupied_q[claim_slot_i] <= 1'b1;
      end
    end
  end

  // Store the record fields with the claim
  always_ff @(posedge clk) begin
    if (meta_valid_i) begin
      slot_meta_q[meta_slot_i] <= meta_i;
    end
  end

  // Keep the order of the dumps
  // The accumulators reach the buffer later than the fields, so a slot enters the order only
  // when its record is complete.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      order_q     <= '0;
    end else begin
      if (push_valid_i) begin
        order_q[write_ptr_q] <= push_slot_i;
        write_ptr_q <= write_ptr_q == LastEntry ? '0 : write_ptr_q + SlotWidth'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == LastEntry ? '0 : read_ptr_q + SlotWidth'(1);
      end
      count_q <= count_q + CountWidth'(push_valid_i) - CountWidth'(pop);
    end
  end

  assign head_valid_o = count_q != '0;
  cg_engine_pick #(
      .item_t(logic [SlotWidth-1:0])
  ) u_order_pick (
      .items_i (order_q),
      .select_i(cg_engine_pkg::slot_select(read_ptr_q)),
      .item_o  (head_slot_o)
  );

  cg_engine_pick #(
      .item_t(cg_engine_pkg::cg_dump_meta_t)
  ) u_meta_pick (
      .items_i (slot_meta_q),
      .select_i(cg_engine_pkg::slot_select(head_slot_o)),
      .item_o  (head_meta_o)
  );

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never push into a full order queue
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_valid_i |-> count_q != CountWidth'(NumSlots) || pop)
  else $error("dump order queue overflow");

  // Push only slots that hold a claimed entry
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> occupied_q[push_slot_i])
  else $error("dump pushed without a claimed entry");

  // Write fields only into the entry claimed in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   meta_valid_i |-> claim_valid_i && claim_ok_o && meta_slot_i == claim_slot_i)
  else $error("dump fields written without a claimed entry");

  // Every queued slot holds its entry
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_o |-> occupied_q[head_slot_o])
  else $error("dump queue head without an entry");

  // Queue no more dumps than entries held
  assert property (@(posedge clk) disable iff (!rst_n) CountWidth'($countones(
      occupied_q
  )) >= count_q)
  else $error("dump queue longer than the held entries");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
