// Sample pacer and gap monitor

module cg_fe_pacer #(
    parameter cg_pkg::cg_cfg_t Cfg        = cg_pkg::CG_CFG,
    parameter int              CountWidth = 5
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fifo_valid_i,
    input  logic [CountWidth-1:0] fifo_count_i,
    output logic                  fifo_pop_o,
    input  logic                  issued_i,
    output logic                  active_o,
    output logic                  gap_evt_o
);

  localparam int Interval = Cfg.pacer_interval;
  localparam int Fill = Cfg.pacer_fill;
  localparam int GapCycles = Cfg.gap_cycles;
  localparam int SpacingWidth = $clog2(Interval + 1);
  localparam int IdleWidth = $clog2(GapCycles + 2);

  typedef logic [SpacingWidth-1:0] spacing_t;
  typedef logic [IdleWidth-1:0] idle_t;

  spacing_t spacing_q;
  logic     run_q;
  idle_t    idle_q;
  logic     seen_q;
  logic     gap_evt_q;
  logic     ready;
  logic     start;
  logic     run_end;
  logic     gap_now;

  // Start a run at the fill, then pop once per interval
  // A run starts on the exact cycle the FIFO shows its second sample, which fixes the time a
  // sample spends in the FIFO. Starting on any later count would blur it by up to a sample.
  assign ready      = spacing_q == spacing_t'(Interval);
  assign start      = ~run_q & ready & fifo_valid_i & (fifo_count_i >= CountWidth'(Fill));
  assign run_end    = run_q & ready & ~fifo_valid_i;
  assign fifo_pop_o = run_q ? (ready & fifo_valid_i) : start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (start) begin
      run_q <= 1'b1;
    end else if (run_end) begin
      run_q <= 1'b0;
    end
  end

  // Count cycles since the last pop
  // The count rests at the interval between runs, so a start never breaks the spacing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_q <= spacing_t'(Interval);
    end else if (fifo_pop_o) begin
      spacing_q <= spacing_t'(1);
    end else if (!ready) begin
      spacing_q <= spacing_q + spacing_t'(1);
    end
  end

  // Watch for gaps at the chain output
  // The idle count saturates one past the gap limit, so each gap gives one event.
  assign gap_now = seen_q & ~issued_i & (idle_q == idle_t'(GapCycles));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q    <= '0;
      seen_q    <= 1'b0;
      gap_evt_q <= 1'b0;
    end else begin
      gap_evt_q <= gap_now;
      if (issued_i) begin
        idle_q <= '0;
        seen_q <= 1'b1;
      end else if (seen_q && idle_q <= idle_t'(GapCycles)) begin
        idle_q <= idle_q + idle_t'(1);
      end
    end
  end

  assign active_o  = seen_q & (idle_q < idle_t'(GapCycles));
  assign gap_evt_o = gap_evt_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  initial begin
    assert (Fill >= 2 && Fill < (1 << (CountWidth - 1)))
    else $fatal(1, "cg_fe_pacer needs a fill of at least two samples");
  end

  // Keep pops at least the interval apart
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop_o |-> ready)
  else $error("pop before the pacer interval");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_pop_o |=> !fifo_pop_o [* (Interval - 1)])
  else $error("pops closer than the pacer interval");

  // Start each run on exactly the fill, with the interval already passed
  assert property (@(posedge clk) disable iff (!rst_n) start |-> fifo_count_i == CountWidth'(Fill))
  else $error("run started past the fill");

  assert property (@(posedge clk) disable iff (!rst_n) !run_q |-> ready)
  else $error("pacer waits for the fill inside the interval");

  // Pop on every interval of a run until the FIFO runs empty
  assert property (@(posedge clk) disable iff (!rst_n) run_q && ready |-> fifo_pop_o || run_end)
  else $error("run skipped a pop");

  // Raise at most one gap event per gap
  assert property (@(posedge clk) disable iff (!rst_n) gap_evt_o |-> !$past(gap_evt_o))
  else $error("gap event longer than one cycle");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
