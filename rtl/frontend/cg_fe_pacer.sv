// Sample pacer and gap monitor

module cg_fe_pacer #(
    parameter cg_pkg::cg_cfg_t Cfg = cg_pkg::CG_CFG
) (
    input  logic clk,
    input  logic rst_n,
    input  logic fifo_valid_i,
    output logic fifo_pop_o,
    input  logic issued_i,
    output logic active_o,
    output logic gap_evt_o
);

  localparam int Interval = Cfg.pacer_interval;
  localparam int GapCycles = Cfg.gap_cycles;
  localparam int SpacingWidth = $clog2(Interval + 1);
  localparam int IdleWidth = $clog2(GapCycles + 2);

  typedef logic [SpacingWidth-1:0] spacing_t;
  typedef logic [IdleWidth-1:0] idle_t;

  spacing_t spacing_q;
  idle_t    idle_q;
  logic     seen_q;
  logic     gap_evt_q;
  logic     ready;
  logic     gap_now;

  // Pop when a sample waits and the interval has passed
  assign ready = spacing_q == spacing_t'(Interval);
  assign fifo_pop_o = fifo_valid_i & ready;

  // Count cycles since the last pop
  // The count starts full, so the first sample after reset leaves at once.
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

  // Keep pops at least the interval apart
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop_o |-> ready)
  else $error("pop before the pacer interval");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_pop_o |=> !fifo_pop_o [* (Interval - 1)])
  else $error("pops closer than the pacer interval");

  // Raise at most one gap event per gap
  assert property (@(posedge clk) disable iff (!rst_n) gap_evt_o |-> !$past(gap_evt_o))
  else $error("gap event longer than one cycle");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
