// Cover points of the slot pipeline

module cg_cover_engine #(
    localparam int NumSlots = cg_pkg::NumSlots,
    localparam int SlotWidth = cg_pkg::SlotWidth
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 valid_i,
    input logic                                 exec_i,
    input cg_pkg::cg_cmd_kind_e                 kind_i,
    input logic                                 dump_i,
    input logic [cg_pkg::ChipWidth-1:0]         chip_i,
    input logic [cg_pkg::MsInCodeWidth-1:0]     ms_in_code_i,
    input logic                                 copy_i,
    input cg_pkg::cg_settings_t                 active_set_i,
    input cg_pkg::cg_settings_t                 shadow_set_i,
    input logic                                 meta_valid_i,
    input logic [SlotWidth-1:0]                 meta_slot_i,
    input cg_engine_pkg::cg_dump_meta_t         meta_i
);

  logic epoch_sample;
  logic replica_change;
  logic mask_change;
  logic [NumSlots-1:0] seen_q;
  logic [NumSlots-1:0] last_bit_q;
  logic overlay_flip;

  // Find the code epoch, where the slot starts a code period with a dump
  assign epoch_sample = dump_i && chip_i == '0 && ms_in_code_i == '0;

  // Compare the committed settings with the ones in use
  assign replica_change = shadow_set_i.pilot_sel != active_set_i.pilot_sel
      || shadow_set_i.b6_blank != active_set_i.b6_blank
      || shadow_set_i.b6_invert != active_set_i.b6_invert;
  assign mask_change = shadow_set_i.mask != active_set_i.mask;

  // Keep the overlay bit of each slot's last wiped dump
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q     <= '0;
      last_bit_q <= '0;
    end else if (meta_valid_i && int'(meta_slot_i) < NumSlots) begin
      seen_q[meta_slot_i]     <= meta_i.overlay_wipe;
      last_bit_q[meta_slot_i] <= meta_i.overlay_bit;
    end
  end

  assign overlay_flip = meta_valid_i && int'(meta_slot_i) < NumSlots && meta_i.overlay_wipe
      && seen_q[meta_slot_i] && meta_i.overlay_bit != last_bit_q[meta_slot_i];

  // verilator lint_off SYNCASYNCNET
  nco_write_on_code_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_i && exec_i && kind_i == cg_pkg::CMD_NCO && epoch_sample);

  replica_change_at_dump :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_i && copy_i && dump_i && replica_change);

  mask_change_at_dump :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_i && copy_i && dump_i && mask_change);

  overlay_bit_transition :
  cover property (@(posedge clk) disable iff (!rst_n) overlay_flip);

  accumulator_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) meta_valid_i && meta_i.saturated);
  // verilator lint_on SYNCASYNCNET

endmodule

bind cg_engine_pipe cg_cover_engine u_cover_engine (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_i     (s1_q.valid),
    .exec_i      (s1_q.exec),
    .kind_i      (s1_q.cmd.kind),
    .dump_i      (s1_q.nco.dump_due),
    .chip_i      (s1_q.nco.chip),
    .ms_in_code_i(s1_q.nco.ms_in_code),
    .copy_i      (s1_q.copy),
    .active_set_i(s1_q.active_set),
    .shadow_set_i(s1_q.shadow_set),
    .meta_valid_i(meta_valid_o),
    .meta_slot_i (meta_slot_o),
    .meta_i      (meta_o)
);
