// Acquisition candidate list

module cg_acq_cand #(
    localparam int unsigned Entries    = cg_acq_pkg::CandEntries,
    localparam int unsigned PhaseWidth = cg_acq_pkg::CellPhaseWidth,
    localparam int unsigned BinWidth   = cg_acq_pkg::CellBinWidth
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear_i,
    input  logic              [PhaseWidth-1:0] period_i,
    input  logic                               cell_valid_i,
    input  cg_acq_pkg::cell_t                  cell_i,
    output logic              [   Entries-1:0] entry_valid_o,
    output cg_acq_pkg::cell_t [   Entries-1:0] entry_o
);

  localparam int unsigned DiffWidth = PhaseWidth + 1;
  localparam int unsigned IndexWidth = $clog2(Entries + 1);
  localparam int unsigned NearLags = cg_acq_pkg::CandNearLags;
  localparam int unsigned NearBins = cg_acq_pkg::CandNearBins;

  logic              [   Entries-1:0]                 valid_q;
  cg_acq_pkg::cell_t [   Entries-1:0]                 entry_q;
  logic                                               compared_q;
  cg_acq_pkg::cell_t                                  cell_q;
  logic              [   Entries-1:0]                 at_least_q;
  logic              [   Entries-1:0]                 near_q;
  logic              [   Entries-1:0]                 at_least;
  logic              [   Entries-1:0]                 near;
  logic              [ DiffWidth-1:0]                 far_lags_q;
  logic                                               drop;
  logic              [   Entries-1:0]                 keep;
  logic              [   Entries-1:0][IndexWidth-1:0] place;
  logic              [IndexWidth-1:0]                 cell_place;
  logic              [IndexWidth-1:0]                 kept;

  // Hold the circular distance limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_lags_q <= '0;
    end else if (clear_i) begin
      far_lags_q <= DiffWidth'(period_i) - DiffWidth'(NearLags);
    end
  end

  // Compare the cell with every entry
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic signed [DiffWidth-1:0] lag;
      logic signed [BinWidth:0] bin_step;
      logic [DiffWidth-1:0] lag_size;
      logic [BinWidth:0] bin_size;

      lag = $signed(DiffWidth'(cell_i.phase)) - $signed(DiffWidth'(entry_q[e].phase));
      bin_step = $signed((BinWidth + 1)'(cell_i.bin)) - $signed((BinWidth + 1)'(entry_q[e].bin));
      lag_size = lag < 0 ? DiffWidth'(-lag) : DiffWidth'(lag);
      bin_size = bin_step < 0 ? (BinWidth + 1)'(-bin_step) : (BinWidth + 1)'(bin_step);
      at_least[e] = valid_q[e] && entry_q[e].value >= cell_i.value;
      near[e] = valid_q[e] && bin_size <= (BinWidth + 1)'(NearBins) &&
          (lag_size <= DiffWidth'(NearLags) || lag_size >= far_lags_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compared_q <= 1'b0;
    end else begin
      compared_q <= cell_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid_i) begin
      cell_q     <= cell_i;
      at_least_q <= at_least;
      near_q     <= near;
    end
  end

  // Drop the cell under a better neighbour, else remove its neighbours
  assign drop = |(near_q & at_least_q);
  assign keep = valid_q & ~near_q;

  // Count the places of the kept entries around the cell
  // The list is sorted, so the entries at least as large as the cell form a
  // prefix and the cell goes right after them.
  always_comb begin
    cell_place = '0;
    kept = '0;
    for (int e = 0; e < Entries; e++) begin
      place[e] = kept + IndexWidth'(!at_least_q[e]);
      if (keep[e]) begin
        kept = kept + 1'b1;
        if (at_least_q[e]) begin
          cell_place = cell_place + 1'b1;
        end
      end
    end
  end

  // Rebuild the list, the ninth entry falling off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (compared_q && !drop) begin
      for (int slot = 0; slot < Entries; slot++) begin
        valid_q[slot] <= IndexWidth'(slot) <= kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compared_q && !drop && !clear_i) begin
      for (int slot = 0; slot < Entries; slot++) begin
        for (int e = 0; e < Entries; e++) begin
          if (keep[e] && place[e] == IndexWidth'(slot)) begin
            entry_q[slot] <= entry_q[e];
          end
        end
        if (cell_place == IndexWidth'(slot)) begin
          entry_q[slot] <= cell_q;
        end
      end
    end
  end

  assign entry_valid_o = valid_q;
  assign entry_o = entry_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // One cell every second cycle at most
  assert property (@(posedge clk) disable iff (!rst_n) compared_q |-> !cell_valid_i)
  else $error("cg_acq_cand: cells on consecutive cycles");

  // Valid entries form a prefix
  assert property (@(posedge clk) disable iff (!rst_n) ((valid_q + 1'b1) & valid_q) == '0)
  else $error("cg_acq_cand: gap in the list");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
