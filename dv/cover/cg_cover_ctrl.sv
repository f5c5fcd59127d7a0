// Cover points of the channel controller

module cg_cover_ctrl (
    input logic clk,
    input logic rst_n,
    input logic lock_update_i,
    input logic jump_early_i,
    input logic jump_late_i
);

  // verilator lint_off SYNCASYNCNET
  side_peak_jump_early :
  cover property (@(posedge clk) disable iff (!rst_n) lock_update_i && jump_early_i);

  side_peak_jump_late :
  cover property (@(posedge clk) disable iff (!rst_n) lock_update_i && jump_late_i);
  // verilator lint_on SYNCASYNCNET

endmodule

// A jump counts only where the lock state writes its record back and keeps the lock
bind cg_chan_ctrl cg_cover_ctrl u_cover_ctrl (
    .clk          (clk),
    .rst_n        (rst_n),
    .lock_update_i(write_back && prep_q.processed && prep_q.state == CH_LOCK && !prep_q.loss_trip),
    .jump_early_i (bump_q.jump_early),
    .jump_late_i  (bump_q.jump_late)
);
