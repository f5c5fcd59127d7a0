// TLP context harness

module cg_fv_tlp #(
    localparam int ChannelWidth = cg_pkg::ChannelWidth,
    localparam int NumContexts = cg_tlp_pkg::NumContexts,
    localparam int ContextWidth = cg_tlp_pkg::ContextWidth
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    offer_i,
    input logic [ChannelWidth-1:0] channel_i,
    input logic                    mark_i,
    input logic                    drain_i
);

  import cg_pkg::*;

  localparam logic [1:0] MarkNone = 2'd0;
  localparam logic [1:0] MarkSecond = 2'd2;

  cg_dump_t dump;
  cg_dump_t dump_q;
  logic held_q;
  logic dump_valid;
  logic dump_ready;
  cg_tlp_result_t result;
  logic result_valid;
  logic take;
  logic pop;
  logic [1:0] next_mark;
  logic [1:0] marks_sent_q;
  logic [1:0] marks_seen_q;
  logic [ContextWidth:0] flight_q;
  logic [ContextWidth:0] busy_count;
  logic mark_ok;
  logic rearm;
  logic context_free;
  logic retire_once;
  cg_coef_use_t dump_use;
  cg_coef_uses_t coef_use;

  // Offer dumps and hold each one until it is taken
  // Two dumps are marked in the sample field, in order, and every other field stays zero
  // because the datapath is cut away in the proof.
  assign next_mark = mark_i && marks_sent_q != MarkSecond ? marks_sent_q + 1'b1 : MarkNone;

  always_comb begin
    if (held_q) begin
      dump = dump_q;
    end else begin
      dump            = '0;
      dump.channel    = channel_i;
      dump.sample     = SampleWidth'(next_mark);
      dump.dump_ms    = DumpMsWidth'(1);
      dump.settings.code_ms = MsInCodeWidth'(1);
    end
  end

  assign dump_valid = held_q || offer_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      dump_q       <= '0;
      marks_sent_q <= MarkNone;
    end else begin
      held_q <= dump_valid && !dump_ready;
      dump_q <= dump;
      if (take && dump.sample[1:0] != MarkNone) begin
        marks_sent_q <= dump.sample[1:0];
      end else if (rearm) begin
        marks_sent_q <= MarkNone;
      end
    end
  end

  // Report each dump's bank once, on the cycle it is first offered
  // The dump then holds its bank until its result leaves, as an engine's dump does from its dump
  // sample. No slot is active, so no bank is held by an active set.
  always_comb begin
    dump_use           = '0;
    dump_use.valid     = offer_i && !held_q;
    dump_use.channel   = dump.channel;
    dump_use.coef_bank = dump.settings.coef_bank;
    for (int engine = 0; engine < NumEngines; engine++) begin
      coef_use[engine] = dump_use;
      coef_use[engine].valid = dump_use.valid &&
          dump.channel >= ChannelWidth'(engine * NumSlots) &&
          dump.channel < ChannelWidth'((engine + 1) * NumSlots);
    end
  end

  // Leave the host port idle
  cg_tlp u_tlp (
      .clk           (clk),
      .rst_n         (rst_n),
      .dump_i        (dump),
      .dump_valid_i  (dump_valid),
      .dump_ready_o  (dump_ready),
      .result_o      (result),
      .result_valid_o(result_valid),
      .result_ready_i(drain_i),
      .reg_req_i     ('0),
      .reg_rsp_o     (),
      .coef_hold_i   ('0),
      .coef_use_i    (coef_use)
  );

  assign take = dump_valid && dump_ready;
  assign pop = result_valid && drain_i;

  // Start over once both marks are out
  // The proof keeps the first two marks only, which is enough for it and closes sooner, and
  // the bench starts over to cover more results.
`ifdef FORMAL
  assign rearm = 1'b0;
`else
  assign rearm = marks_sent_q == MarkSecond && marks_seen_q == MarkSecond;
`endif

  // Hand out the marked results once each and in order
  assign mark_ok = result.sample[1:0] == MarkNone || result.sample[1:0] == marks_seen_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_seen_q <= MarkNone;
      flight_q     <= '0;
    end else begin
      if (pop && result.sample[1:0] != MarkNone) begin
        marks_seen_q <= result.sample[1:0];
      end else if (rearm) begin
        marks_seen_q <= MarkNone;
      end
      flight_q <= flight_q + (ContextWidth + 1)'(take) - (ContextWidth + 1)'(pop);
    end
  end

  // Match the busy contexts to the dumps in flight
  always_comb begin
    busy_count = '0;
    for (int index = 0; index < NumContexts; index++) begin
      busy_count += (ContextWidth + 1)'(u_tlp.busy_q[index]);
    end
  end

  assign context_free = !take || !u_tlp.busy_q[u_tlp.tail_q];
  assign retire_once = !u_tlp.retire ||
      (u_tlp.busy_q[u_tlp.retire_context] && !u_tlp.done_q[u_tlp.retire_context]);

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);

  // Take each dump into its own free context
  assert property (@(posedge clk) !rst_n || context_free);
  assert property (@(posedge clk) !rst_n || busy_count == flight_q);
  assert property (@(posedge clk) !rst_n || flight_q <= (ContextWidth + 1)'(NumContexts));

  // Retire each context once and hand out each result once, in order
  assert property (@(posedge clk) !rst_n || retire_once);
  assert property (@(posedge clk) !rst_n || !pop || mark_ok);
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take each dump into its own free context
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !u_tlp.busy_q[u_tlp.tail_q])
  else $error("dump taken into a busy context");

  assert property (@(posedge clk) disable iff (!rst_n)
                   busy_count == flight_q && flight_q <= (ContextWidth + 1)'(NumContexts))
  else $error("%0d contexts busy with %0d dumps in flight", busy_count, flight_q);

  // Retire each context once and hand out each result once, in order
  assert property (@(posedge clk) disable iff (!rst_n) u_tlp.retire |-> retire_once)
  else $error("context retired twice");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> mark_ok)
  else $error("marked result out of order or repeated");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
