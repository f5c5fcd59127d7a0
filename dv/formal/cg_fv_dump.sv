// Dump arbiter and queue harness

module cg_fv_dump #(
    parameter int SeqWidth = 3,
    parameter int DrainGap = 4,
    parameter int WaitBound = 20,
    parameter int FlightBound = 24,
    localparam int NumEngines = cg_pkg::NumEngines,
    localparam int EngineWidth = $clog2(NumEngines)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumEngines-1:0] offer_i,
    input logic                  drain_i,
    input logic [EngineWidth-1:0] watch_i,
    input logic                  mark_i
);

  typedef struct packed {
    logic [EngineWidth-1:0] engine;
    logic [SeqWidth-1:0]    seq;
    logic [1:0]             mark;
  } item_t;

  // Marks of the two tracked dumps, in the order they are sent
  localparam logic [1:0] MarkNone = 2'd0;
  localparam logic [1:0] MarkFirst = 2'd1;
  localparam logic [1:0] MarkSecond = 2'd2;

  localparam int GapWidth = $clog2(DrainGap);
  localparam int WaitWidth = $clog2(WaitBound + 1) + 1;

  item_t [NumEngines-1:0] in_item;
  logic [NumEngines-1:0] in_valid;
  logic [NumEngines-1:0] in_ready;
  logic [NumEngines-1:0] held_q;
  logic [NumEngines-1:0][SeqWidth-1:0] sent_q;
  logic [NumEngines-1:0][SeqWidth-1:0] expect_q;
  logic [NumEngines-1:0][WaitWidth-1:0] wait_q;
  logic [NumEngines-1:0][EngineWidth:0] passed_q;
  logic [GapWidth-1:0] gap_q;
  logic [EngineWidth-1:0] watch_q;
  logic [1:0] marks_sent_q;
  logic [1:0] marks_seen_q;
  logic [1:0] next_mark;
  logic [WaitWidth-1:0] flight_q;

  item_t arb_item;
  logic arb_valid;
  logic arb_ready;
  item_t out_item;
  logic out_valid;
  logic out_ready;
  logic pop;
  logic in_order;
  logic mark_ok;
  logic rearm;

  // Pick the watched engine in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_i;
    end
  end

  // Start over once both marks are out
  assign rearm = marks_sent_q == MarkSecond && marks_seen_q == MarkSecond;

  // Mark two of the watched engine's dumps on request
  assign next_mark = mark_i && marks_sent_q != MarkSecond ? marks_sent_q + 1'b1 : MarkNone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_sent_q <= MarkNone;
    end else if (in_valid[watch_q] && in_ready[watch_q] && in_item[watch_q].mark != MarkNone) begin
      marks_sent_q <= in_item[watch_q].mark;
    end else if (rearm) begin
      marks_sent_q <= MarkNone;
    end
  end

  // Offer dumps and hold each one until it is taken
  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine
    logic [1:0] mark_q;

    assign in_valid[e] = held_q[e] | offer_i[e];
    assign in_item[e] = '{
            engine: EngineWidth'(e),
            seq: sent_q[e],
            mark: held_q[e] ? mark_q : (watch_q == EngineWidth'(e) ? next_mark : MarkNone)
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q <= MarkNone;
      end else begin
        mark_q <= in_item[e].mark;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[e] <= 1'b0;
        sent_q[e] <= '0;
      end else begin
        held_q[e] <= in_valid[e] && !in_ready[e];
        if (in_valid[e] && in_ready[e]) begin
          sent_q[e] <= sent_q[e] + 1'b1;
        end
      end
    end
  end

  // Drain the queue at least once every DrainGap cycles, as the TLP takes one dump per frame
  assign out_ready = drain_i || gap_q == GapWidth'(DrainGap - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (out_ready) begin
      gap_q <= '0;
    end else begin
      gap_q <= gap_q + 1'b1;
    end
  end

  cg_dump_arb #(
      .dump_t(item_t)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_i       (in_item),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .out_o      (arb_item),
      .out_valid_o(arb_valid),
      .out_ready_i(arb_ready)
  );

  cg_dump_fifo #(
      .item_t(item_t),
      .Depth (4)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_i       (arb_item),
      .in_valid_i (arb_valid),
      .in_ready_o (arb_ready),
      .out_o      (out_item),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready)
  );

  // Expect each engine's dumps in the order they were sent
  assign pop = out_valid && out_ready;
  assign in_order = out_item.seq == expect_q[out_item.engine];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else if (pop) begin
      expect_q[out_item.engine] <= expect_q[out_item.engine] + 1'b1;
    end
  end

  // Take the marks once each and in order
  assign mark_ok = out_item.mark == MarkNone ||
      (out_item.engine == watch_q && out_item.mark == marks_seen_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_seen_q <= MarkNone;
    end else if (pop && out_item.mark != MarkNone) begin
      marks_seen_q <= out_item.mark;
    end else if (rearm) begin
      marks_seen_q <= MarkNone;
    end
  end

  // Count the cycles the oldest mark is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (marks_sent_q == marks_seen_q || (pop && out_item.mark != MarkNone)) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + 1'b1;
    end
  end

  // Count the cycles and the grants an offered dump waits
  for (genvar e = 0; e < NumEngines; e++) begin : gen_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[e]   <= '0;
        passed_q[e] <= '0;
      end else if (!in_valid[e] || in_ready[e]) begin
        wait_q[e]   <= '0;
        passed_q[e] <= '0;
      end else begin
        wait_q[e] <= wait_q[e] + 1'b1;
        if (in_ready != '0) begin
          passed_q[e] <= passed_q[e] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);

  // Pass every dump once and in order
  assert property (@(posedge clk) !rst_n || !pop || mark_ok);
  assert property (@(posedge clk) !rst_n || flight_q < WaitWidth'(FlightBound));

  // Serve every engine within the bounds
  for (genvar e = 0; e < NumEngines; e++) begin : gen_bound
    assert property (@(posedge clk) !rst_n || wait_q[e] < WaitWidth'(WaitBound));
    assert property (@(posedge clk) !rst_n || passed_q[e] < (EngineWidth + 1)'(NumEngines));
  end
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Pass every dump once and in order
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> mark_ok)
  else $error("marked dump of engine %0d out of order", out_item.engine);

  assert property (@(posedge clk) disable iff (!rst_n)
                   marks_sent_q != marks_seen_q |-> flight_q < WaitWidth'(FlightBound - 1))
  else $error("marked dump of engine %0d lost", watch_q);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> in_order)
  else $error("dump of engine %0d out of order: %0d, expected %0d", out_item.engine, out_item.seq,
              expect_q[out_item.engine]);

  // Serve every engine within the bounds
  for (genvar e = 0; e < NumEngines; e++) begin : gen_bound
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid[e] && !in_ready[e] |-> wait_q[e] < WaitWidth'(WaitBound - 1))
    else $error("engine %0d waited %0d cycles", e, wait_q[e] + 1);
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid[e] && !in_ready[e] |=> passed_q[e] < (EngineWidth + 1)'(NumEngines))
    else $error("engine %0d passed over %0d times", e, passed_q[e]);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
