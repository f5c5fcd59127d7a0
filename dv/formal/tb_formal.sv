// Simulation of the proof harnesses

module tb_formal;

  import cg_pkg::*;

  localparam int Cycles = 200000;
  localparam int WriteHalf = 18;
  localparam int ReadHalf = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b1;
  logic rd_rst_n = 1'b1;

  // Dump arbiter and queue
  logic [NumEngines-1:0] dump_offer;
  logic dump_drain;
  logic [1:0] dump_watch;
  logic dump_mark;

  // Sample FIFO
  logic fifo_push;
  logic fifo_pop;

  // Engine steps and registers
  cg_engine_pkg::cg_nco_t nco;
  cg_engine_pkg::cg_ctrl_t ctrl;
  cg_settings_t settings;
  cg_engine_pkg::cg_cmd_t cmd;
  cg_update_t update;
  logic take;
  logic exec;
  logic same_seq;
  logic regs_start;
  logic regs_write;
  logic regs_issue;
  logic [3:0] regs_slot;
  logic [7:0] regs_offset;
  logic [31:0] regs_wdata;
  logic [NumSlots-1:0] regs_busy;
  logic [ApplyWidth-1:0] regs_last_index;
  logic regs_cmd_clear;
  logic regs_commit_clear;
  logic [SlotWidth-1:0] regs_pipe_slot;
  logic [cg_engine_pkg::NumFlags-1:0] regs_flags;

  // TLP
  logic tlp_offer;
  logic [ChannelWidth-1:0] tlp_channel;
  logic tlp_mark;
  logic tlp_drain;

  // Record writer
  logic [5:0] rec_base;
  logic [2:0] rec_size;
  logic rec_fire;
  logic [1:0] rec_host_op;
  logic rec_awready;
  logic rec_wready;
  logic rec_bvalid;
  logic rec_berror;

  // Record burst engine
  logic [5:0] axi_base;
  logic [4:0] axi_last;
  logic axi_offer;
  logic axi_ring;
  logic [4:0] axi_start;
  logic [4:0] axi_units;
  logic axi_beat;
  logic axi_awready;
  logic axi_wready;
  logic axi_bvalid;
  logic axi_berror;

  int fifo_pops = 0;
  int fifo_resets = 0;
  int dump_pops = 0;
  int shared_samples = 0;
  int refusals = 0;
  int tlp_results = 0;
  int ring_moves = 0;
  int ring_drops = 0;
  int ring_stops = 0;
  int split_records = 0;

  cg_fv_dump u_dump (
      .clk    (clk),
      .rst_n  (rst_n),
      .offer_i(dump_offer),
      .drain_i(dump_drain),
      .watch_i(dump_watch),
      .mark_i (dump_mark)
  );

  cg_fv_fifo u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .push_i  (fifo_push),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .pop_i   (fifo_pop)
  );

  cg_fv_steps u_steps (
      .clk       (clk),
      .nco_i     (nco),
      .ctrl_i    (ctrl),
      .set_i     (settings),
      .cmd_i     (cmd),
      .update_i  (update),
      .take_i    (take),
      .exec_i    (exec),
      .same_seq_i(same_seq)
  );

  cg_fv_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (regs_start),
      .write_i       (regs_write),
      .issue_i       (regs_issue),
      .host_slot_i   (regs_slot),
      .offset_i      (regs_offset),
      .wdata_i       (regs_wdata),
      .busy_i        (regs_busy),
      .last_index_i  (regs_last_index),
      .cmd_clear_i   (regs_cmd_clear),
      .commit_clear_i(regs_commit_clear),
      .pipe_slot_i   (regs_pipe_slot),
      .flag_set_i    (regs_flags)
  );

  cg_fv_tlp u_tlp (
      .clk      (clk),
      .rst_n    (rst_n),
      .offer_i  (tlp_offer),
      .channel_i(tlp_channel),
      .mark_i   (tlp_mark),
      .drain_i  (tlp_drain)
  );

  cg_fv_rec u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .base_i   (rec_base),
      .size_i   (rec_size),
      .fire_i   (rec_fire),
      .host_op_i(rec_host_op),
      .awready_i(rec_awready),
      .wready_i (rec_wready),
      .bvalid_i (rec_bvalid),
      .berror_i (rec_berror)
  );

  cg_fv_rec_axi u_rec_axi (
      .clk      (clk),
      .rst_n    (rst_n),
      .base_i   (axi_base),
      .last_i   (axi_last),
      .offer_i  (axi_offer),
      .ring_i   (axi_ring),
      .start_i  (axi_start),
      .units_i  (axi_units),
      .beat_i   (axi_beat),
      .awready_i(axi_awready),
      .wready_i (axi_wready),
      .bvalid_i (axi_bvalid),
      .berror_i (axi_berror)
  );

  // Fill a packed value with random words
  function automatic logic [1023:0] random_bits();
    logic [1023:0] value;
    for (int word = 0; word < 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Run the core clock and the two FIFO clocks
  always #5 clk = ~clk;
  always #(WriteHalf) wr_clk = ~wr_clk;
  always #(ReadHalf) rd_clk = ~rd_clk;

  // Drive the core-clock harnesses
  always @(negedge clk) begin
    dump_offer        <= NumEngines'($urandom);
    dump_drain        <= ($urandom % 4) == 0;
    dump_mark         <= ($urandom % 8) == 0;

    nco               <= $bits(nco)'(random_bits());
    ctrl              <= $bits(ctrl)'(random_bits());
    settings          <= $bits(settings)'(random_bits());
    cmd               <= $bits(cmd)'(random_bits());
    update            <= $bits(update)'(random_bits());
    take              <= $urandom % 2;
    exec              <= $urandom % 2;
    same_seq          <= ($urandom % 4) != 0;

    regs_start        <= $urandom % 2;
    regs_write        <= ($urandom % 4) != 0;
    regs_issue        <= ($urandom % 2) == 0;
    regs_slot         <= 4'($urandom % 12);
    regs_offset       <= 8'($urandom);
    regs_wdata        <= $urandom;
    regs_busy         <= NumSlots'($urandom);
    regs_last_index   <= ApplyWidth'($urandom % 128);
    regs_cmd_clear    <= ($urandom % 4) == 0;
    regs_commit_clear <= ($urandom % 4) == 0;
    regs_pipe_slot    <= SlotWidth'($urandom % NumSlots);
    regs_flags        <= '0;

    tlp_offer         <= ($urandom % 16) == 0;
    tlp_channel       <= ChannelWidth'($urandom % 4);
    tlp_mark          <= ($urandom % 4) == 0;
    tlp_drain         <= ($urandom % 2) == 0;

    rec_fire          <= ($urandom % 24) == 0;
    rec_host_op       <= ($urandom % 64) == 0 ? 2'($urandom) : 2'd0;
    rec_awready       <= $urandom % 2;
    rec_wready        <= ($urandom % 4) != 0;
    rec_bvalid        <= $urandom % 2;
    rec_berror        <= ($urandom % 128) == 0;

    axi_offer         <= ($urandom % 8) == 0;
    axi_ring          <= $urandom % 2;
    axi_start         <= 5'($urandom);
    axi_units         <= ($urandom % 2) == 0 ? 5'($urandom % 4) : 5'($urandom);
    axi_beat          <= ($urandom % 4) != 0;
    axi_awready       <= $urandom % 2;
    axi_wready        <= ($urandom % 4) != 0;
    axi_bvalid        <= $urandom % 2;
    axi_berror        <= ($urandom % 64) == 0;
  end

  // Push and pop samples, and reset either side now and then
  always @(negedge wr_clk) begin
    fifo_push <= $urandom % 2;
    if (rd_rst_n && ($urandom % 700) == 0) begin
      wr_rst_n <= 1'b0;
      fifo_resets++;
    end else begin
      wr_rst_n <= 1'b1;
    end
  end

  always @(negedge rd_clk) begin
    fifo_pop <= ($urandom % 8) != 0;
    if (wr_rst_n && ($urandom % 5000) == 0) begin
      rd_rst_n <= 1'b0;
      fifo_resets++;
    end else begin
      rd_rst_n <= 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (u_fifo.pop) begin
      fifo_pops++;
    end
  end

  // Count the cases each check needs
  always @(posedge clk) begin
    if (rst_n) begin
      dump_pops += int'(u_dump.pop);
      shared_samples += int'(u_steps.shared_nco);
      refusals += int'(u_regs.rsp.ready && u_regs.issue_write && u_regs.pending_q);
      tlp_results += int'(u_tlp.pop);
      ring_moves += int'(u_rec.moved);
      ring_drops += int'(u_rec.drop);
      ring_stops += int'(u_rec.b_fire && u_rec.axi_rsp.bresp != AxiRespOkay);
      split_records += int'(u_rec_axi.done && u_rec_axi.acked_q != '0);
    end
  end

  // Reset, run and report
  initial begin
    rec_base = 6'($urandom);
    rec_size = 3'($urandom);
    axi_base = 6'($urandom);
    axi_last = 5'($urandom);
    $display("formal_tb: running %0d core cycles", Cycles);

    // Give the resets a falling edge, because the flops start unknown
    #1;
    rst_n = 1'b0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int block = 1; block <= 4; block++) begin
      repeat (Cycles / 4) @(negedge clk);
      $display("formal_tb: %0d cycles, %0d samples read through %0d FIFO resets", block * Cycles / 4,
               fifo_pops, fifo_resets);
    end
    $display("formal_tb: dumps %0d, shared samples %0d, refused commands %0d, TLP results %0d",
             dump_pops, shared_samples, refusals, tlp_results);
    $display("formal_tb: ring moves %0d, drops %0d, stops %0d, records of several bursts %0d",
             ring_moves, ring_drops, ring_stops, split_records);
    if (fifo_pops == 0 || fifo_resets == 0 || dump_pops == 0 || shared_samples == 0 ||
        refusals == 0 || tlp_results == 0 || ring_moves == 0 || ring_drops == 0 || ring_stops == 0 ||
        split_records == 0)
    begin
      $fatal(1, "formal_tb: a check was never exercised");
    end
    $display("formal_tb: done");
    $finish;
  end

endmodule
