// Product sum passes over the spectrum banks

module cg_acq_sum #(
    localparam int unsigned PositionWidth = cg_acq_pkg::FftLog,
    localparam int unsigned SampleWidth   = cg_acq_pkg::FftInWidth,
    localparam int unsigned BankWord      = 4 * cg_acq_pkg::SpectrumWidth,
    localparam int unsigned RowWidth      = cg_acq_pkg::BankAddrWidth,
    localparam int unsigned BankWidth     = cg_acq_pkg::BankWidth,
    localparam int unsigned CountWidth    = cg_acq_pkg::FrameCountWidth
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                energy_done_i,
    input  logic              [ CountWidth-1:0] stored_i,
    input  logic                                pass_valid_i,
    input  cg_acq_pkg::pass_t                   pass_i,
    output logic                                pass_pop_o,
    input  logic                                write_valid_i,
    input  logic                                write_code_i,
    input  logic              [  BankWidth-1:0] write_bank_i,
    input  logic              [   RowWidth-1:0] write_row_i,
    input  logic              [   BankWord-1:0] write_data_i,
    output logic                                out_valid_o,
    input  logic                                out_pop_i,
    output logic              [SampleWidth-1:0] out_re_o,
    output logic              [SampleWidth-1:0] out_im_o
);

  import cg_acq_pkg::*;

  // Leave the unused status outputs of the queues open.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned Lanes = CorrLanes;
  localparam int unsigned Points = FftPoints;
  localparam int unsigned BinWord = 2 * SpectrumWidth;
  localparam int unsigned PartialWord = 4 * PartialWidth;
  localparam int unsigned PartialRows = Points / 2;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    logic to_fft;
    logic partial_out;
    logic [PositionWidth-1:0] bin;
  } tag_t;

  typedef struct packed {
    logic [SampleWidth-1:0] re;
    logic [SampleWidth-1:0] im;
  } sample_t;

  typedef struct packed {
    logic [BankAddrWidth-1:0] row;
    logic [PartialWord-1:0]   data;
  } partial_write_t;

  logic                        pass_pop;
  logic    [OutCountWidth-1:0] out_queue_count;
  sample_t                     out_sample;

  // Reverse the twelve low bits of a bin, which gives its bank row
  function automatic bank_addr_t bank_row(logic [PositionWidth-1:0] bin);
    bank_addr_t row;
    for (int b = 0; b < BankAddrWidth; b++) begin
      row[b] = bin[BankAddrWidth-1-b];
    end
    return row;
  endfunction

  logic                                               pass_active_q;
  pass_t                                              pass_q;
  logic       [ PositionWidth-1:0]                    issue_bin_q;
  logic       [ OutCountWidth-1:0]                    inflight_q;
  logic                                               issue;
  logic       [ PositionWidth-1:0]                    signal_bin;
  bank_addr_t                                         signal_row;
  bank_addr_t                                         code_row;
  logic                                               partial_read;
  logic                                               s1_valid_q;
  logic                                               s1_signal_high_q;
  logic                                               s1_code_high_q;
  logic                                               s1_partial_high_q;
  // Waive the pass fields that only the issue side reads.
  // verilator lint_off UNUSEDSIGNAL
  pass_t                                              s1_pass_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [   SignalBanks-1:0][     BankWord-1:0] signal_data;
  logic       [     CodeBanks-1:0][     BankWord-1:0] code_data;
  logic       [   PartialWord-1:0]                    partial_data;
  logic       [2*PartialWidth-1:0]                    partial_high_q;
  logic                                               corr_valid_q;
  logic       [         Lanes-1:0]                    corr_lane_on_q;
  logic       [         Lanes-1:0][SpectrumWidth-1:0] corr_signal_re_q;
  logic       [         Lanes-1:0][SpectrumWidth-1:0] corr_signal_im_q;
  logic       [         Lanes-1:0][SpectrumWidth-1:0] corr_code_re_q;
  logic       [         Lanes-1:0][SpectrumWidth-1:0] corr_code_im_q;
  logic       [         Lanes-1:0][             15:0] corr_cosine_q;
  logic       [         Lanes-1:0][             15:0] corr_sine_q;
  logic       [         Lanes-1:0][ExponentWidth-1:0] corr_shift_q;
  logic                                               corr_partial_on_q;
  logic       [  PartialWidth-1:0]                    corr_partial_re_q;
  logic       [  PartialWidth-1:0]                    corr_partial_im_q;
  logic                                               corr_valid;
  logic       [  PartialWidth-1:0]                    corr_partial_re;
  logic       [  PartialWidth-1:0]                    corr_partial_im;
  logic       [   SampleWidth-1:0]                    corr_sum_re;
  logic       [   SampleWidth-1:0]                    corr_sum_im;
  tag_t                                               tag_head;
  logic                                               credit;

  assign pass_pop = !pass_active_q && pass_valid_i && energy_done_i && stored_i >= pass_i.need;
  assign credit = 32'(out_queue_count) + 32'(inflight_q) < 32'(OutDepth);
  assign issue = pass_active_q && (!pass_q.to_fft || credit);
  assign signal_bin = issue_bin_q + PositionWidth'(signed'(pass_q.shift_bins));
  assign signal_row = bank_row(signal_bin);
  assign code_row = bank_row(issue_bin_q);
  assign partial_read = issue && pass_q.partial_in && !issue_bin_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      pass_q        <= '0;
      issue_bin_q   <= '0;
      inflight_q    <= '0;
      s1_valid_q    <= 1'b0;
    end else begin
      if (pass_pop) begin
        pass_active_q <= 1'b1;
        pass_q        <= pass_i;
        issue_bin_q   <= '0;
      end else if (issue) begin
        issue_bin_q <= issue_bin_q + 1'b1;
        if (issue_bin_q == PositionWidth'(Points - 1)) begin
          pass_active_q <= 1'b0;
        end
      end
      inflight_q <= inflight_q + OutCountWidth'(issue) - OutCountWidth'(corr_valid);
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    s1_signal_high_q  <= signal_bin[PositionWidth-1];
    s1_code_high_q    <= issue_bin_q[PositionWidth-1];
    s1_partial_high_q <= issue_bin_q[0];
    s1_pass_q         <= pass_q;
  end

  // Signal spectrum banks
  for (genvar b = 0; b < SignalBanks; b++) begin : gen_signal_bank
    logic read_hit;
    logic write_hit;
    always_comb begin
      read_hit = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        if (issue && pass_q.lane_on[l] && pass_q.signal_bank[l] == BankWidth'(b)) begin
          read_hit = 1'b1;
        end
      end
    end
    assign write_hit = write_valid_i && !write_code_i && write_bank_i == BankWidth'(b);

    cg_ram_sp #(
        .Depth(BankRows),
        .Width(BankWord)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (read_hit || write_hit),
        .we_i   (write_hit),
        .addr_i (write_hit ? write_row_i : signal_row),
        .wdata_i(write_data_i),
        .rdata_o(signal_data[b])
    );

`ifndef SYNTHESIS
    // verilator lint_off SYNCASYNCNET
    // A bank is never read and written in one cycle
    assert property (@(posedge clk) disable iff (!rst_n) !(read_hit && write_hit))
    else $error("cg_acq_sum: signal bank %0d read and written", b);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // Code spectrum banks
  for (genvar b = 0; b < CodeBanks; b++) begin : gen_code_bank
    logic read_hit;
    logic write_hit;
    always_comb begin
      read_hit = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        if (issue && pass_q.lane_on[l] && pass_q.code_bank[l] == CodeBankWidth'(b)) begin
          read_hit = 1'b1;
        end
      end
    end
    assign write_hit = write_valid_i && write_code_i && write_bank_i == BankWidth'(b);

    cg_ram_sp #(
        .Depth(BankRows),
        .Width(BankWord)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (read_hit || write_hit),
        .we_i   (write_hit),
        .addr_i (write_hit ? write_row_i : code_row),
        .wdata_i(write_data_i),
        .rdata_o(code_data[b])
    );

`ifndef SYNTHESIS
    // verilator lint_off SYNCASYNCNET
    assert property (@(posedge clk) disable iff (!rst_n) !(read_hit && write_hit))
    else $error("cg_acq_sum: code bank %0d read and written", b);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // Partial sums of bins 2j and 2j + 1 in row j
  logic           [2*PartialWidth-1:0] partial_low_q;
  logic                                partial_push;
  partial_write_t                      partial_push_item;
  logic                                partial_write;
  logic                                partial_write_valid;
  partial_write_t                      partial_write_item;

  // Queue the row writes into the cycles without a read
  assign partial_write = partial_write_valid && !partial_read;

  cg_acq_queue #(
      .item_t(partial_write_t),
      .Depth (2)
  ) u_partial_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (partial_push),
      .item_i (partial_push_item),
      .pop_i  (partial_write),
      .full_o (),
      .valid_o(partial_write_valid),
      .item_o (partial_write_item),
      .count_o()
  );

  cg_ram_sp #(
      .Depth(PartialRows),
      .Width(PartialWord)
  ) u_partial (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (partial_read || partial_write),
      .we_i   (!partial_read),
      .addr_i (partial_read ? bank_addr_t'(issue_bin_q >> 1) : partial_write_item.row),
      .wdata_i(partial_write_item.data),
      .rdata_o(partial_data)
  );

  // Pick each lane's bins from its banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_q <= 1'b0;
    end else begin
      corr_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      logic [BankWord-1:0] signal_word;
      logic [BankWord-1:0] code_word;
      logic [ BinWord-1:0] signal_pick;
      logic [ BinWord-1:0] code_pick;
      signal_word = signal_data[s1_pass_q.signal_bank[l]];
      code_word   = code_data[s1_pass_q.code_bank[l]];
      signal_pick = s1_signal_high_q ? signal_word[BankWord-1:BinWord] : signal_word[BinWord-1:0];
      code_pick   = s1_code_high_q ? code_word[BankWord-1:BinWord] : code_word[BinWord-1:0];
      corr_signal_re_q[l] <= signal_pick[SpectrumWidth-1:0];
      corr_signal_im_q[l] <= signal_pick[BinWord-1:SpectrumWidth];
      corr_code_re_q[l]   <= code_pick[SpectrumWidth-1:0];
      corr_code_im_q[l]   <= code_pick[BinWord-1:SpectrumWidth];
    end
    corr_lane_on_q    <= s1_pass_q.lane_on;
    corr_cosine_q     <= s1_pass_q.cosine;
    corr_sine_q       <= s1_pass_q.sine;
    corr_shift_q      <= s1_pass_q.shift;
    corr_partial_on_q <= s1_pass_q.partial_in;
    if (s1_partial_high_q) begin
      {corr_partial_im_q, corr_partial_re_q} <= partial_high_q;
    end else begin
      {corr_partial_im_q, corr_partial_re_q} <= partial_data[2*PartialWidth-1:0];
    end
    if (s1_valid_q && !s1_partial_high_q) begin
      partial_high_q <= partial_data[PartialWord-1:2*PartialWidth];
    end
  end

  cg_acq_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (corr_valid_q),
      .lane_on_i   (corr_lane_on_q),
      .signal_re_i (corr_signal_re_q),
      .signal_im_i (corr_signal_im_q),
      .code_re_i   (corr_code_re_q),
      .code_im_i   (corr_code_im_q),
      .cosine_i    (corr_cosine_q),
      .sine_i      (corr_sine_q),
      .shift_i     (corr_shift_q),
      .partial_on_i(corr_partial_on_q),
      .partial_re_i(corr_partial_re_q),
      .partial_im_i(corr_partial_im_q),
      .valid_o     (corr_valid),
      .partial_re_o(corr_partial_re),
      .partial_im_o(corr_partial_im),
      .sum_re_o    (corr_sum_re),
      .sum_im_o    (corr_sum_im)
  );

  // Follow each issued bin to the product sum output
  cg_acq_queue #(
      .item_t(tag_t),
      .Depth (OutDepth)
  ) u_tag_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (issue),
      .item_i ('{to_fft: pass_q.to_fft, partial_out: pass_q.partial_out, bin: issue_bin_q}),
      .pop_i  (corr_valid),
      .full_o (),
      .valid_o(),
      .item_o (tag_head),
      .count_o()
  );

  cg_acq_queue #(
      .item_t(sample_t),
      .Depth (OutDepth)
  ) u_out_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (corr_valid && tag_head.to_fft),
      .item_i ('{re: corr_sum_re, im: corr_sum_im}),
      .pop_i  (out_pop_i),
      .full_o (),
      .valid_o(out_valid_o),
      .item_o (out_sample),
      .count_o(out_queue_count)
  );

  // Pair the partial sums for the buffer
  assign partial_push = corr_valid && tag_head.partial_out && tag_head.bin[0];
  assign partial_push_item = '{
          row: bank_addr_t'(tag_head.bin >> 1),
          data: {corr_partial_im, corr_partial_re, partial_low_q}
      };

  always_ff @(posedge clk) begin
    if (corr_valid && tag_head.partial_out && !tag_head.bin[0]) begin
      partial_low_q <= {corr_partial_im, corr_partial_re};
    end
  end

  assign pass_pop_o = pass_pop;
  assign out_re_o   = out_sample.re;
  assign out_im_o   = out_sample.im;

  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never overrun the product sum queue
  assert property (@(posedge clk) disable iff (!rst_n)
                   corr_valid && tag_head.to_fft |-> out_queue_count < OutCountWidth'(OutDepth))
  else $error("cg_acq_sum: product sum queue overrun");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
