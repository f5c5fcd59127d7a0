// Overlay rotation matcher

module cg_ctrl_overlay
  import cg_ctrl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       valid_i,
    input  logic                       confirm_i,
    input  logic    [MaxSearchLen-1:0] signs_i,
    input  logic    [MaxSearchLen-1:0] bits_i,
    input  logic    [  CountWidth-1:0] periods_i,
    input  logic    [  CountWidth-1:0] agree_i,
    output logic                       valid_o,
    output winner_t                    winner_o
);

  localparam int Latency = 3;
  localparam int KeyWidth = CountWidth + 1;
  localparam int AgreeWidth = RotationWidth + 1;

  logic [Latency-1:0] valid_q;

  logic confirm_q;
  logic [CountWidth-1:0] periods_q;
  logic [CountWidth-1:0] agree_q;
  logic [MaxSearchLen-1:0] signs_q;
  logic [MaxSearchLen-1:0] mask_q;
  logic [2*MaxSearchLen-1:0] doubled_q;

  logic confirm_2q;
  logic [CountWidth-1:0] periods_2q;
  logic [CountWidth-1:0] agree_2q;
  logic [MaxSearchLen-1:0][AgreeWidth-1:0] rotation_agree_q;

  logic [MaxSearchLen-1:0] mask;
  logic [MaxSearchLen-1:0] masked_bits;
  logic [2*MaxSearchLen-1:0] doubled;

  // Count the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // Repeat the collected bits once past the overlay length
  // Bits at and above the length can be left over from an earlier collection, so they are
  // masked before the copy is shifted in.
  always_comb begin
    if (periods_i >= CountWidth'(MaxSearchLen)) begin
      mask = '1;
    end else begin
      mask = (MaxSearchLen'(1) << periods_i[RotationWidth-1:0]) - 1'b1;
    end
    masked_bits = bits_i & mask;
    doubled = {{MaxSearchLen{1'b0}}, masked_bits} |
        ({{MaxSearchLen{1'b0}}, masked_bits} << periods_i[RotationWidth:0]);
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      confirm_q <= confirm_i;
      periods_q <= periods_i;
      agree_q   <= agree_i;
      signs_q   <= signs_i;
      mask_q    <= mask;
      doubled_q <= doubled;
    end
  end

  // Count the agreements of every rotation in an adder tree
  function automatic logic [AgreeWidth-1:0] count_ones(input logic [MaxSearchLen-1:0] value);
    logic [MaxSearchLen-1:0][AgreeWidth-1:0] sums;
    for (int k = 0; k < MaxSearchLen; k++) begin
      sums[k] = AgreeWidth'(value[k]);
    end
    for (int width = MaxSearchLen / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        sums[k] = sums[2*k] + sums[2*k+1];
      end
    end
    return sums[0];
  endfunction

  // The counts are formed inside the enabled block, so a simulation skips them between results.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      confirm_2q <= confirm_q;
      periods_2q <= periods_q;
      agree_2q   <= agree_q;
      for (int rotation = 0; rotation < MaxSearchLen; rotation++) begin
        rotation_agree_q[rotation] <=
            count_ones(mask_q & ~(signs_q ^ doubled_q[rotation+:MaxSearchLen]));
      end
    end
  end

  // Rank the candidates of every rotation
  // The key is the error count with the inverted flag below it, so an in-phase candidate wins a
  // tie. Rotations past the length take the largest key and lose every tie to rotation 0.
  function automatic winner_t pick_winner();
    logic [MaxSearchLen-1:0][KeyWidth-1:0] keys;
    logic [MaxSearchLen-1:0][KeyWidth-1:0] best_key;
    logic [MaxSearchLen-1:0][RotationWidth-1:0] best_rotation;
    winner_t winner;

    for (int rotation = 0; rotation < MaxSearchLen; rotation++) begin
      logic [CountWidth-1:0] agreements;
      logic [CountWidth-1:0] in_phase_errors;
      logic in_range;

      agreements = confirm_2q ? agree_2q : CountWidth'(rotation_agree_q[rotation]);
      in_phase_errors = periods_2q - agreements;
      in_range = confirm_2q ? (rotation == 0) : (CountWidth'(rotation) < periods_2q);

      if (!in_range) begin
        keys[rotation] = '1;
      end else if (agreements < in_phase_errors) begin
        keys[rotation] = {agreements, 1'b1};
      end else begin
        keys[rotation] = {in_phase_errors, 1'b0};
      end
    end

    // Pick the smallest key in a tree, the lower rotation on a tie
    for (int rotation = 0; rotation < MaxSearchLen; rotation++) begin
      best_key[rotation] = keys[rotation];
      best_rotation[rotation] = RotationWidth'(rotation);
    end
    for (int width = MaxSearchLen / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        if (best_key[2*k+1] < best_key[2*k]) begin
          best_key[k] = best_key[2*k+1];
          best_rotation[k] = best_rotation[2*k+1];
        end else begin
          best_key[k] = best_key[2*k];
          best_rotation[k] = best_rotation[2*k];
        end
      end
    end

    winner.rotation = best_rotation[0];
    winner.inverted = best_key[0][0];
    winner.errors   = best_key[0][KeyWidth-1:1];
    return winner;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      winner_o <= pick_winner();
    end
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Check the inputs and the winner
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_i && !confirm_i |-> periods_i >= 1 &&
                   periods_i <= CountWidth'(MaxSearchLen))
  else $error("ctrl_overlay: search over %0d periods", periods_i);

  assert property (@(posedge clk) disable iff (!rst_n) valid_o |-> winner_o.errors <= periods_2q)
  else $error("ctrl_overlay: %0d errors over %0d periods", winner_o.errors, periods_2q);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
