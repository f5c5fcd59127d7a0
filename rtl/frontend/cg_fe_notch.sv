// Adaptive complex notch

module cg_fe_notch #(
    parameter bit Exclude = 1'b0,
    parameter bit Cascade = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  cg_pkg::cg_fe_word_t             word_i,
    input  cg_pkg::cg_fe_peer_t             peer_i,
    input  cg_pkg::cg_fe_cascade_t          cascade_i,
    input  cg_pkg::cg_fe_notch_cfg_t        cfg_i,
    input  logic                     [15:0] separation_i,
    output cg_pkg::cg_fe_word_t             word_o,
    output cg_pkg::cg_fe_peer_t             peer_o,
    output cg_pkg::cg_fe_cascade_t          cascade_o,
    output logic signed              [15:0] z_re_o,
    output logic signed              [15:0] z_im_o,
    output logic                     [31:0] power_o,
    output logic                            locked_o,
    output logic                            applied_o,
    output logic                            lock_evt_o
);

  localparam int WordBits = cg_pkg::FeWordBits;
  localparam int ResBits = 16;
  localparam int PredBits = 17;
  localparam int ZBits = 26;
  localparam int ZShift = 10;
  localparam int OpBits = 17;
  localparam int ProdBits = 2 * OpBits;
  localparam int GradBits = ProdBits + 1;
  localparam int PowerBits = 32;
  localparam int NumSteps = 10;
  localparam int StepWidth = $clog2(NumSteps + 1);

  typedef logic signed [ResBits-1:0] res_t;
  typedef logic signed [PredBits-1:0] pred_t;
  typedef logic signed [ZBits-1:0] z_t;
  typedef logic signed [OpBits-1:0] op_t;
  typedef logic signed [ProdBits-1:0] prod_t;
  typedef logic signed [GradBits-1:0] grad_t;
  typedef logic [PowerBits-1:0] power_t;
  typedef logic [StepWidth-1:0] step_t;

  localparam logic [1:0] ModeOff = 2'd0;
  localparam logic [1:0] ModeOn = 2'd1;
  localparam logic [1:0] ModeAuto = 2'd2;

  // Settings and sample
  cg_pkg::cg_fe_notch_cfg_t                cfg_q;
  logic                     [        15:0] separation_q;
  cg_pkg::cg_fe_peer_t                     peer_q;
  logic signed              [WordBits-1:0] x_re_q;
  logic signed              [WordBits-1:0] x_im_q;
  logic                                    commit_q;
  logic                                    applied_q;
  logic                                    applied_prev_q;
  logic                                    status_locked_q;
  logic signed              [        15:0] status_z_re_q;
  logic signed              [        15:0] status_z_im_q;
  power_t                                  status_power_q;
  logic                                    locked_shown;
  step_t                                   step_q;

  // Filter state
  z_t                                      z_re_q;
  z_t                                      z_im_q;
  res_t                                    f1_re_q;
  res_t                                    f1_im_q;
  res_t                                    f2_re_q;
  res_t                                    f2_im_q;
  res_t                                    e1_re_q;
  res_t                                    e1_im_q;
  res_t                                    f3_re_q;
  res_t                                    f3_im_q;
  res_t                                    c2_re_q;
  res_t                                    c2_im_q;
  logic                                    c2_valid_q;
  power_t                                  power_q;
  logic                                    locked_q;

  // Datapath registers
  op_t                                     op_a_q          [2];
  op_t                                     op_b_q          [2];
  prod_t                                   prod_q          [2];
  pred_t                                   p_re_q;
  pred_t                                   p_im_q;
  res_t                                    f_re_q;
  res_t                                    f_im_q;
  res_t                                    e_re_q;
  res_t                                    e_im_q;
  prod_t                                   grad_part_q;
  grad_t                                   g_re_q;
  grad_t                                   g_im_q;
  power_t                                  square_q;
  logic signed              [ PowerBits:0] power_diff_q;
  cg_pkg::cg_fe_word_t                     word_q;

  logic                                    start;
  logic                                    restart_commit;
  logic                                    restart_exclude;
  logic                                    adapting;
  logic                                    lock_next;
  logic                                    lock_change;
  logic                                    lock_evt_q;
  logic                                    close;
  z_t                                      init_re;
  z_t                                      init_im;
  logic signed              [        15:0] z_re_short;
  logic signed              [        15:0] z_im_short;
  res_t                                    grad_err_re;
  res_t                                    grad_err_im;
  res_t                                    grad_reg_re;
  res_t                                    grad_reg_im;

  function automatic pred_t round_pred(logic signed [ProdBits:0] sum);
    logic signed [ProdBits:0] shifted;
    shifted = (sum + (ProdBits + 1)'(1 << 13)) >>> 14;
    if (shifted > (ProdBits + 1)'(2 ** (PredBits - 1) - 1)) begin
      return pred_t'(2 ** (PredBits - 1) - 1);
    end else if (shifted < -(ProdBits + 1)'(2 ** (PredBits - 1))) begin
      return pred_t'(-(2 ** (PredBits - 1)));
    end
    return pred_t'(shifted);
  endfunction

  function automatic res_t sat_res(logic signed [ProdBits:0] value);
    if (value > (ProdBits + 1)'(2 ** (ResBits - 1) - 1)) begin
      return res_t'(2 ** (ResBits - 1) - 1);
    end else if (value < -(ProdBits + 1)'(2 ** (ResBits - 1))) begin
      return res_t'(-(2 ** (ResBits - 1)));
    end
    return res_t'(value);
  endfunction

  function automatic z_t step_z(z_t z, grad_t grad, logic [4:0] mu);
    logic signed [GradBits:0] sum;
    sum = (GradBits + 1)'(z) + (GradBits + 1)'(grad >>> mu);
    if (sum > (GradBits + 1)'(2 ** (ZBits - 1) - 1)) begin
      return z_t'(2 ** (ZBits - 1) - 1);
    end else if (sum < -(GradBits + 1)'(2 ** (ZBits - 1))) begin
      return z_t'(-(2 ** (ZBits - 1)));
    end
    return z_t'(sum);
  endfunction

  function automatic logic signed [WordBits-1:0] sat_word(res_t value);
    if (value > res_t'(2 ** (WordBits - 1) - 1)) begin
      return (WordBits)'(2 ** (WordBits - 1) - 1);
    end else if (value < -res_t'(2 ** (WordBits - 1))) begin
      return (WordBits)'(-(2 ** (WordBits - 1)));
    end
    return value[WordBits-1:0];
  endfunction

  function automatic logic [15:0] distance(logic signed [15:0] a, logic signed [15:0] b);
    logic signed [16:0] diff;
    diff = 17'(a) - 17'(b);
    return diff[16] ? 16'(-diff) : 16'(diff);
  endfunction

  assign z_re_short = 16'(z_re_q >>> ZShift);
  assign z_im_short = 16'(z_im_q >>> ZShift);
  assign init_re = z_t'(cfg_i.init_re) <<< ZShift;
  assign init_im = z_t'(cfg_i.init_im) <<< ZShift;

  // Restart on a commit that turns the notch on
  assign start = word_i.valid;
  assign restart_commit = start & word_i.commit & (cfg_q.mode == ModeOff) & (cfg_i.mode != ModeOff);
  assign adapting = cfg_q.mode != ModeOff;

  // Pick the error and regressor of the LMS step
  // The first notch steps on the cascade error of two samples back, because the error of the
  // last notch on the previous sample is formed only after this notch has issued its gradient.
  assign grad_err_re = c2_valid_q ? c2_re_q : e1_re_q;
  assign grad_err_im = c2_valid_q ? c2_im_q : e1_im_q;
  assign grad_reg_re = c2_valid_q ? f3_re_q : f2_re_q;
  assign grad_reg_im = c2_valid_q ? f3_im_q : f2_im_q;

  // Restart notch 2 when it sits on the interferer of notch 1
  assign close = (distance(
      z_re_short, peer_q.z_re
  ) < separation_q) & (distance(
      z_im_short, peer_q.z_im
  ) < separation_q);
  assign restart_exclude = Exclude & (step_q == step_t'(NumSteps)) & adapting & locked_q &
      peer_q.adapting & peer_q.locked & close;

  // Track the band power against the threshold
  always_comb begin
    lock_next = locked_q;
    if (!locked_q && power_q > cfg_q.threshold) begin
      lock_next = 1'b1;
    end else if (locked_q && power_q < (cfg_q.threshold >> 1)) begin
      lock_next = 1'b0;
    end
  end

  assign lock_change = ((step_q == step_t'(8)) & adapting & (lock_next != locked_q)) |
      ((restart_commit | restart_exclude) & locked_q);

  // Step through the sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= '0;
      cfg_q        <= '0;
      separation_q <= '0;
      peer_q       <= '0;
      x_re_q       <= '0;
      x_im_q       <= '0;
      commit_q     <= 1'b0;
    end else begin
      if (start) begin
        step_q   <= step_t'(1);
        x_re_q   <= word_i.i;
        x_im_q   <= word_i.q;
        commit_q <= word_i.commit;
        peer_q   <= peer_i;
      end else if (step_q != '0) begin
        step_q <= (step_q == step_t'(NumSteps)) ? '0 : step_q + step_t'(1);
      end
      if (start && word_i.commit) begin
        cfg_q        <= cfg_i;
        separation_q <= separation_i;
      end
    end
  end

  // Issue the multiplies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_a_q <= '{default: '0};
      op_b_q <= '{default: '0};
      prod_q <= '{default: '0};
    end else begin
      prod_q[0] <= op_a_q[0] * op_b_q[0];
      prod_q[1] <= op_a_q[1] * op_b_q[1];
      unique case (step_q)
        step_t'(1): begin
          op_a_q[0] <= op_t'(z_re_short);
          op_b_q[0] <= op_t'(f1_re_q);
          op_a_q[1] <= op_t'(z_im_short);
          op_b_q[1] <= op_t'(f1_im_q);
        end
        step_t'(2): begin
          op_a_q[0] <= op_t'(z_re_short);
          op_b_q[0] <= op_t'(f1_im_q);
          op_a_q[1] <= op_t'(z_im_short);
          op_b_q[1] <= op_t'(f1_re_q);
        end
        step_t'(3): begin
          op_a_q[0] <= op_t'(f1_re_q);
          op_b_q[0] <= op_t'(f1_re_q);
          op_a_q[1] <= op_t'(f1_im_q);
          op_b_q[1] <= op_t'(f1_im_q);
        end
        step_t'(4): begin
          op_a_q[0] <= op_t'({1'b0, cfg_q.radius});
          op_b_q[0] <= op_t'(p_re_q);
          op_a_q[1] <= op_t'(grad_err_re);
          op_b_q[1] <= op_t'(grad_reg_re);
        end
        step_t'(5): begin
          op_a_q[0] <= op_t'({1'b0, cfg_q.radius});
          op_b_q[0] <= op_t'(p_im_q);
          op_a_q[1] <= op_t'(grad_err_im);
          op_b_q[1] <= op_t'(grad_reg_im);
        end
        step_t'(6): begin
          op_a_q[0] <= op_t'(grad_err_im);
          op_b_q[0] <= op_t'(grad_reg_re);
          op_a_q[1] <= op_t'(grad_err_re);
          op_b_q[1] <= op_t'(grad_reg_im);
        end
        default: ;
      endcase
    end
  end

  // Form the prediction, resonator, error and gradient
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_re_q       <= '0;
      p_im_q       <= '0;
      f_re_q       <= '0;
      f_im_q       <= '0;
      e_re_q       <= '0;
      e_im_q       <= '0;
      grad_part_q  <= '0;
      g_re_q       <= '0;
      g_im_q       <= '0;
      square_q     <= '0;
      power_diff_q <= '0;
    end else begin
      unique case (step_q)
        step_t'(3): p_re_q <= round_pred((ProdBits + 1)'(prod_q[0]) - (ProdBits + 1)'(prod_q[1]));
        step_t'(4): p_im_q <= round_pred((ProdBits + 1)'(prod_q[0]) + (ProdBits + 1)'(prod_q[1]));
        step_t'(5): square_q <= power_t'(prod_q[0]) + power_t'(prod_q[1]);
        step_t'(6): begin
          f_re_q <= sat_res((ProdBits + 1)'(x_re_q) + ((ProdBits + 1)'(prod_q[0]) + 128 >>> 8));
          grad_part_q <= prod_q[1];
          power_diff_q <= (PowerBits + 1)'(square_q) - (PowerBits + 1)'(power_q);
        end
        step_t'(7): begin
          f_im_q <= sat_res((ProdBits + 1)'(x_im_q) + ((ProdBits + 1)'(prod_q[0]) + 128 >>> 8));
          g_re_q <= grad_t'(grad_part_q) + grad_t'(prod_q[1]);
          e_re_q <= sat_res((ProdBits + 1)'(f_re_q) - (ProdBits + 1)'(p_re_q));
        end
        step_t'(8): begin
          g_im_q <= grad_t'(prod_q[0]) - grad_t'(prod_q[1]);
          e_im_q <= sat_res((ProdBits + 1)'(f_im_q) - (ProdBits + 1)'(p_im_q));
        end
        default: ;
      endcase
    end
  end

  // Update the filter state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_re_q   <= '0;
      z_im_q   <= '0;
      f1_re_q  <= '0;
      f1_im_q  <= '0;
      f2_re_q  <= '0;
      f2_im_q  <= '0;
      e1_re_q  <= '0;
      e1_im_q  <= '0;
      power_q  <= '0;
      locked_q <= 1'b0;
    end else if (restart_commit) begin
      z_re_q   <= init_re;
      z_im_q   <= init_im;
      f1_re_q  <= '0;
      f1_im_q  <= '0;
      f2_re_q  <= '0;
      f2_im_q  <= '0;
      e1_re_q  <= '0;
      e1_im_q  <= '0;
      power_q  <= '0;
      locked_q <= 1'b0;
    end else if (restart_exclude) begin
      z_re_q   <= z_t'(cfg_q.init_re) <<< ZShift;
      z_im_q   <= z_t'(cfg_q.init_im) <<< ZShift;
      f1_re_q  <= '0;
      f1_im_q  <= '0;
      f2_re_q  <= '0;
      f2_im_q  <= '0;
      e1_re_q  <= '0;
      e1_im_q  <= '0;
      power_q  <= '0;
      locked_q <= 1'b0;
    end else if (adapting) begin
      unique case (step_q)
        step_t'(7): begin
          power_q <= power_t'($signed({1'b0, power_q}) + (power_diff_q >>> cfg_q.power_shift));
        end
        step_t'(8): begin
          locked_q <= lock_next;
        end
        step_t'(9): begin
          z_re_q  <= step_z(z_re_q, g_re_q, cfg_q.mu);
          z_im_q  <= step_z(z_im_q, g_im_q, cfg_q.mu);
          f2_re_q <= f1_re_q;
          f2_im_q <= f1_im_q;
          f1_re_q <= f_re_q;
          f1_im_q <= f_im_q;
          e1_re_q <= e_re_q;
          e1_im_q <= e_im_q;
        end
        default: ;
      endcase
    end
  end

  // Keep the cascade error and the older resonator value
  // In step 10 the last notch still holds its error of the previous sample, whatever the spacing
  // of the samples, so the hand-off always belongs to one known sample.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_prev_q <= 1'b0;
      f3_re_q        <= '0;
      f3_im_q        <= '0;
      c2_re_q        <= '0;
      c2_im_q        <= '0;
      c2_valid_q     <= 1'b0;
    end else if (restart_commit || restart_exclude) begin
      applied_prev_q <= 1'b0;
      f3_re_q        <= '0;
      f3_im_q        <= '0;
      c2_re_q        <= '0;
      c2_im_q        <= '0;
      c2_valid_q     <= 1'b0;
    end else if (adapting) begin
      if (step_q == step_t'(1)) begin
        applied_prev_q <= applied_q;
      end
      if (step_q == step_t'(9)) begin
        f3_re_q <= f2_re_q;
        f3_im_q <= f2_im_q;
      end
      if (step_q == step_t'(NumSteps)) begin
        c2_re_q    <= cascade_i.e_re;
        c2_im_q    <= cascade_i.e_im;
        c2_valid_q <= Cascade & applied_prev_q & cascade_i.adapting;
      end
    end
  end

  // Decide the output of the sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= 1'b0;
      lock_evt_q <= 1'b0;
      word_q    <= '0;
    end else begin
      word_q.valid <= step_q == step_t'(9);
      lock_evt_q   <= lock_change;
      if (step_q == step_t'(1)) begin
        applied_q <= (cfg_q.mode == ModeOn) | ((cfg_q.mode == ModeAuto) & locked_q);
      end
      if (step_q == step_t'(9)) begin
        word_q.commit <= commit_q;
        word_q.i      <= applied_q ? sat_word(e_re_q) : x_re_q;
        word_q.q      <= applied_q ? sat_word(e_im_q) : x_im_q;
      end
    end
  end

  // Show the state of the whole sample
  // The band power, the lock flag and z are written in steps 7 to 9, and a restart by the
  // separation rule sets them back in step 10, so the notch that applies the rule shows copies
  // taken in step 10 to avoid showing values that no sample ends with.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_locked_q <= 1'b0;
      status_z_re_q   <= '0;
      status_z_im_q   <= '0;
      status_power_q  <= '0;
    end else if (restart_commit) begin
      status_locked_q <= 1'b0;
      status_z_re_q   <= cfg_i.init_re;
      status_z_im_q   <= cfg_i.init_im;
      status_power_q  <= '0;
    end else if (restart_exclude) begin
      status_locked_q <= 1'b0;
      status_z_re_q   <= cfg_q.init_re;
      status_z_im_q   <= cfg_q.init_im;
      status_power_q  <= '0;
    end else if (adapting && step_q == step_t'(NumSteps)) begin
      status_locked_q <= locked_q;
      status_z_re_q   <= z_re_short;
      status_z_im_q   <= z_im_short;
      status_power_q  <= power_q;
    end
  end

  assign word_o             = word_q;
  assign peer_o.adapting    = adapting;
  assign peer_o.locked      = locked_q;
  assign peer_o.z_re        = z_re_short;
  assign peer_o.z_im        = z_im_short;
  assign cascade_o.adapting = adapting;
  assign cascade_o.e_re     = e_re_q;
  assign cascade_o.e_im     = e_im_q;
  assign z_re_o             = Exclude ? status_z_re_q : z_re_short;
  assign z_im_o             = Exclude ? status_z_im_q : z_im_short;
  assign power_o            = Exclude ? status_power_q : power_q;
  assign locked_shown       = Exclude ? status_locked_q : locked_q;
  assign locked_o           = locked_shown;
  assign applied_o          = (cfg_q.mode == ModeOn) | ((cfg_q.mode == ModeAuto) & locked_shown);
  assign lock_evt_o         = lock_evt_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Take a sample only between two samples
  assert property (@(posedge clk) disable iff (!rst_n) word_i.valid |-> step_q == '0 ||
                   step_q == step_t'(NumSteps))
  else $error("notch sample while the previous one is in flight");

  // Keep the band power inside its range
  assert property (@(posedge clk) disable iff (!rst_n) power_q <= power_t'(32'h8000_0000))
  else $error("notch band power out of range");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
