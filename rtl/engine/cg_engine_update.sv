// Pending loop updates

module cg_engine_update #(
    parameter int unsigned EngineIndex = 0,
    parameter type update_t = cg_pkg::cg_update_t,
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int ChannelWidth = cg_pkg::ChannelWidth
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  update_t                 update_i,
    input  logic                    update_valid_i,
    output logic                    update_ready_o,
    input  logic                    clear_i,
    input  logic    [SlotWidth-1:0] clear_slot_i,
    output update_t [ NumSlots-1:0] pending_o,
    output logic    [ NumSlots-1:0] valid_o,
    output logic                    overrun_o,
    output logic    [SlotWidth-1:0] overrun_slot_o
);

  localparam logic [ChannelWidth-1:0] FirstChannel = ChannelWidth'(EngineIndex * NumSlots);

  update_t [NumSlots-1:0] pending_q;
  logic slot_pending;
  logic [NumSlots-1:0] valid_q;
  logic ready_q;
  logic [ChannelWidth-1:0] channel_offset;
  logic [SlotWidth-1:0] slot;
  logic in_range;
  logic accept;
  logic replaced;
  logic overrun_q;
  logic [SlotWidth-1:0] overrun_slot_q;

  // Accept updates from the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign update_ready_o = ready_q;

  // Find the slot of the channel
  assign channel_offset = update_i.channel - FirstChannel;
  assign in_range = channel_offset < ChannelWidth'(NumSlots);
  assign slot = SlotWidth'(channel_offset);
  assign accept = update_valid_i && ready_q && in_range;

  // Replace a pending update that the pipeline does not take in this cycle
  cg_engine_pick #(
      .item_t(logic)
  ) u_valid_pick (
      .items_i (valid_q),
      .select_i(cg_engine_pkg::slot_select(slot)),
      .item_o  (slot_pending)
  );

  assign replaced = accept && slot_pending && !(clear_i && clear_slot_i == slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= '0;
      overrun_q      <= 1'b0;
      overrun_slot_q <= '0;
    end else begin
      if (clear_i) begin
        valid_q[clear_slot_i] <= 1'b0;
      end
      if (accept) begin
        valid_q[slot] <= 1'b1;
      end
      overrun_q      <= replaced;
      overrun_slot_q <= slot;
    end
  end

  // Store the record
  always_ff @(posedge clk) begin
    if (accept) begin
      pending_q[slot] <= update_i;
    end
  end

  assign pending_o = pending_q;

  assign valid_o = valid_q;
  assign overrun_o = overrun_q;
  assign overrun_slot_o = overrun_slot_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take and drop updates for other engines
  // A loop processor may send one update to every engine, so only the owner stores it.
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_i && !in_range |=> $stable(
      pending_q
  ) && !overrun_o)
  else $error("update for channel %0d stored in engine %0d", update_i.channel, EngineIndex);

  // Clear only an existing slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_i |-> clear_slot_i < SlotWidth'(NumSlots))
  else $error("update clear of slot %0d", clear_slot_i);

  // Fill an entry only from an arrival
  for (genvar entry = 0; entry < NumSlots; entry++) begin : g_fill_check
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        valid_q[entry]
    ) |-> $past(
        accept && slot == SlotWidth'(entry)
    ))
    else $error("pending update appeared in slot %0d without an arrival", entry);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
