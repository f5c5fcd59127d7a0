// Cover points of the acquisition search

module cg_cover_acq_cand #(
    localparam int unsigned Entries    = cg_acq_pkg::CandEntries,
    localparam int unsigned PhaseWidth = cg_acq_pkg::CellPhaseWidth,
    localparam int unsigned BinWidth   = cg_acq_pkg::CellBinWidth,
    localparam int unsigned DiffWidth  = PhaseWidth + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    clear_i,
    input logic                                    cell_valid_i,
    input cg_acq_pkg::cell_t                       cell_i,
    input logic              [       Entries-1:0] valid_i,
    input cg_acq_pkg::cell_t [       Entries-1:0] entry_i,
    input logic              [     DiffWidth-1:0] far_lags_i,
    input logic                                    compared_i,
    input logic                                    drop_i,
    input logic              [       Entries-1:0] near_i
);

  logic [Entries-1:0] equal;
  logic [Entries-1:0] across_end;

  // Repeat the neighbour test for entries that are near only across the end of the period
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic signed [DiffWidth-1:0] lag;
      logic signed [BinWidth:0] bin_step;
      logic [DiffWidth-1:0] lag_size;
      logic [BinWidth:0] bin_size;

      lag = $signed(DiffWidth'(cell_i.phase)) - $signed(DiffWidth'(entry_i[e].phase));
      bin_step = $signed((BinWidth + 1)'(cell_i.bin)) - $signed((BinWidth + 1)'(entry_i[e].bin));
      lag_size = lag < 0 ? DiffWidth'(-lag) : DiffWidth'(lag);
      bin_size = bin_step < 0 ? (BinWidth + 1)'(-bin_step) : (BinWidth + 1)'(bin_step);
      equal[e] = valid_i[e] && entry_i[e].value == cell_i.value;
      across_end[e] = valid_i[e] && bin_size <= (BinWidth + 1)'(cg_acq_pkg::CandNearBins)
          && lag_size > DiffWidth'(cg_acq_pkg::CandNearLags) && lag_size >= far_lags_i;
    end
  end

  // verilator lint_off SYNCASYNCNET
  candidate_replaces_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      compared_i && !drop_i && !clear_i && $countones(near_i) >= 2);

  candidate_equal_value :
  cover property (@(posedge clk) disable iff (!rst_n) cell_valid_i && !clear_i && |equal);

  candidate_neighbour_across_period_end :
  cover property (@(posedge clk) disable iff (!rst_n) cell_valid_i && !clear_i && |across_end);
  // verilator lint_on SYNCASYNCNET

endmodule

module cg_cover_acq_store #(
    parameter int unsigned Width = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid_i,
    input logic signed [Width-1:0] re_i,
    input logic signed [Width-1:0] im_i
);

  localparam logic signed [Width-1:0] Limit = Width'(cg_acq_pkg::SpectrumLimit);

  // verilator lint_off SYNCASYNCNET
  spectrum_bin_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_i && (re_i > Limit || re_i < -Limit || im_i > Limit || im_i < -Limit));
  // verilator lint_on SYNCASYNCNET

endmodule

module cg_cover_acq_corr #(
    parameter int unsigned Width    = 32,
    parameter int unsigned SumWidth = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid_i,
    input logic signed [Width-1:0] re_i,
    input logic signed [Width-1:0] im_i
);

  localparam logic signed [Width-1:0] High = Width'((64'sd1 <<< (SumWidth - 1)) - 64'sd1);
  localparam logic signed [Width-1:0] Low = -Width'(64'sd1 <<< (SumWidth - 1));

  // verilator lint_off SYNCASYNCNET
  coherent_sum_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_i && (re_i > High || re_i < Low || im_i > High || im_i < Low));
  // verilator lint_on SYNCASYNCNET

endmodule

module cg_cover_acq_search #(
    parameter int unsigned ExponentWidth = cg_acq_pkg::ExponentWidth
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     window_i,
    input logic                     later_i,
    input logic [ExponentWidth-1:0] exponent_i,
    input logic [ExponentWidth-1:0] largest_i
);

  // verilator lint_off SYNCASYNCNET
  windows_with_different_exponents :
  cover property (@(posedge clk) disable iff (!rst_n) window_i && later_i && exponent_i != largest_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind cg_acq_cand cg_cover_acq_cand u_cover_cand (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .cell_valid_i(cell_valid_i),
    .cell_i      (cell_i),
    .valid_i     (valid_q),
    .entry_i     (entry_q),
    .far_lags_i  (far_lags_q),
    .compared_i  (compared_q),
    .drop_i      (drop),
    .near_i      (near_q)
);

bind cg_acq_store cg_cover_acq_store #(
    .Width(InWidth + 1)
) u_cover_store (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rounded_valid_q),
    .re_i   (re_q),
    .im_i   (im_q)
);

bind cg_acq_corr cg_cover_acq_corr #(
    .Width   (PartialWidth),
    .SumWidth(SumWidth)
) u_cover_corr (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_q[Stages-2]),
    .re_i   (total_re),
    .im_i   (total_im)
);

bind cg_acq_search cg_cover_acq_search u_cover_search (
    .clk       (clk),
    .rst_n     (rst_n),
    .window_i  (mix_exponent_valid && energy_mode_q),
    .later_i   (energy_window_q != '0),
    .exponent_i(mix_exponent),
    .largest_i (exponent_max_q)
);
