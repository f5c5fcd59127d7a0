// DC removal

module cg_fe_dc (
    input  logic                       clk,
    input  logic                       rst_n,
    input  cg_pkg::cg_fe_word_t        word_i,
    input  logic                       enable_i,
    input  logic                [ 3:0] shift_i,
    output cg_pkg::cg_fe_word_t        word_o,
    output logic signed         [19:0] dc_i_o,
    output logic signed         [19:0] dc_q_o
);

  localparam int WordBits = cg_pkg::FeWordBits;
  localparam int DcBits = 20;
  localparam int FracBits = 8;

  typedef logic signed [DcBits-1:0] dc_t;
  typedef logic signed [DcBits+1:0] diff_t;
  typedef logic signed [WordBits-1:0] word_t;

  logic                      enable_q;
  logic                [3:0] shift_q;
  logic                      pending_q;
  dc_t                       dc_i_q;
  dc_t                       dc_q_q;
  diff_t                     diff_i_q;
  diff_t                     diff_q_q;
  cg_pkg::cg_fe_word_t       word_q;
  logic                [3:0] shift;
  logic                [3:0] shift_now;
  diff_t                     half_step;

  function automatic word_t remove(word_t x, dc_t dc);
    logic signed [DcBits-FracBits:0] value;
    value = (DcBits - FracBits + 1)'(x) - (DcBits - FracBits + 1)'(dc >>> FracBits) -
        (DcBits - FracBits + 1)'(dc[FracBits-1]);
    if (value > (DcBits - FracBits + 1)'(2 ** (WordBits - 1) - 1)) begin
      return word_t'(2 ** (WordBits - 1) - 1);
    end else if (value < -(DcBits - FracBits + 1)'(2 ** (WordBits - 1))) begin
      return word_t'(-(2 ** (WordBits - 1)));
    end
    return word_t'(value);
  endfunction

  function automatic dc_t track(dc_t dc, diff_t diff, logic [3:0] k);
    diff_t sum;
    sum = diff_t'(dc) + (diff >>> k);
    if (sum > diff_t'(2 ** (DcBits - 1) - 1)) begin
      return dc_t'(2 ** (DcBits - 1) - 1);
    end else if (sum < -diff_t'(2 ** (DcBits - 1))) begin
      return dc_t'(-(2 ** (DcBits - 1)));
    end
    return dc_t'(sum);
  endfunction

  // Take the settings with a committed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      shift_q  <= 4'd10;
    end else if (word_i.valid && word_i.commit) begin
      enable_q <= enable_i;
      shift_q  <= shift_i;
    end
  end

  // Round the estimate step to nearest
  // The half step goes into the error one cycle before the shift, so that the estimate update keeps
  // a single adder. It uses the shift of the sample, which may arrive with it.
  assign shift_now = word_i.commit ? shift_i : shift_q;
  assign half_step = diff_t'(1) <<< ((shift_now == 4'd0) ? 4'd0 : shift_now - 4'd1);

  // Subtract the estimate and form its error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q    <= '0;
      diff_i_q  <= '0;
      diff_q_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      word_q.valid <= word_i.valid;
      pending_q    <= word_i.valid;
      if (word_i.valid) begin
        word_q.commit <= word_i.commit;
        word_q.i      <= word_i.i;
        word_q.q      <= word_i.q;
        diff_i_q      <= (diff_t'(word_i.i) <<< FracBits) - diff_t'(dc_i_q) + half_step;
        diff_q_q      <= (diff_t'(word_i.q) <<< FracBits) - diff_t'(dc_q_q) + half_step;
      end
    end
  end

  // Both steps use the settings of the sample, which may arrive with it
  assign shift = (shift_q == 4'd0) ? 4'd1 : shift_q;

  // Move the estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i_q <= '0;
      dc_q_q <= '0;
    end else if (pending_q && enable_q) begin
      dc_i_q <= track(dc_i_q, diff_i_q, shift);
      dc_q_q <= track(dc_q_q, diff_q_q, shift);
    end
  end

  always_comb begin
    word_o = word_q;
    if (enable_q) begin
      word_o.i = remove(word_q.i, dc_i_q);
      word_o.q = remove(word_q.q, dc_q_q);
    end
  end

  assign dc_i_o = dc_i_q;
  assign dc_q_o = dc_q_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take a sample only between two samples
  assert property (@(posedge clk) disable iff (!rst_n) word_i.valid |-> !pending_q)
  else $error("DC removal sample while the previous one is in flight");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
