// FFT delay line

module cg_acq_fft_delay #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 32
) (
    input  logic             clk,
    // Only the macro form has control state, so the flop forms leave the reset unused.
    // verilator lint_off UNUSEDSIGNAL
    input  logic             rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             step_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  localparam int unsigned FlopLimit = 4096;

  if (Depth == 1) begin : gen_flop
    always_ff @(posedge clk) begin
      if (step_i) begin
        data_o <= data_i;
      end
    end

  end else if (Depth * Width <= FlopLimit) begin : gen_flops
    logic [Depth-1:0][Width-1:0] line_q;

    // Shift on every step
    always_ff @(posedge clk) begin
      if (step_i) begin
        line_q <= {line_q[Depth-2:0], data_i};
      end
    end

    assign data_o = line_q[Depth-1];

  end else begin : gen_ram
    // Pair two samples per word so that one single-port access per step
    // suffices. Pairs are written on even steps and read on odd steps, and
    // the read word is held because the following write leaves the macro
    // output undefined.
    localparam int unsigned Words = Depth / 2;
    localparam int unsigned WordAddrWidth = $clog2(Words);

    // Put a short line in one wide macro rather than a column of deep ones, whose rows it
    // would mostly leave empty.
    localparam int unsigned MacroDepth = (Words <= 64) ? 64 : (Words <= 256) ? 256 : 2048;

    logic                     phase_q;
    logic [WordAddrWidth-1:0] word_q;
    logic [WordAddrWidth-1:0] write_addr;
    logic [WordAddrWidth-1:0] read_addr;
    logic [        Width-1:0] first_q;
    logic [      2*Width-1:0] pair_q;
    logic [      2*Width-1:0] read_word;
    logic [      2*Width-1:0] hold_q;
    logic                     fresh_q;

    if (Depth % 2 != 0 || Depth < 8) begin : gen_bad_depth
      $error("cg_acq_fft_delay: RAM delay %0d must be even and at least 8", Depth);
    end

    // Count steps and words
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q <= 1'b0;
        word_q  <= '0;
        fresh_q <= 1'b0;
      end else begin
        fresh_q <= step_i && phase_q;
        if (step_i) begin
          phase_q <= !phase_q;
          if (phase_q) begin
            word_q <= (word_q == WordAddrWidth'(Words - 1)) ? '0 : word_q + 1'b1;
          end
        end
      end
    end

    // Collect the pair
    always_ff @(posedge clk) begin
      if (step_i) begin
        if (!phase_q) begin
          first_q <= data_i;
        end else begin
          pair_q <= {data_i, first_q};
        end
      end
    end

    // Address the word written last lap, or the one read next
    assign write_addr = (word_q == '0) ? WordAddrWidth'(Words - 1) : word_q - 1'b1;
    assign read_addr  = (word_q == WordAddrWidth'(Words - 1)) ? '0 : word_q + 1'b1;

    cg_ram_sp #(
        .Depth     (Words),
        .Width     (2 * Width),
        .MacroDepth(MacroDepth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (step_i),
        .we_i   (!phase_q),
        .addr_i (phase_q ? read_addr : write_addr),
        .wdata_i(pair_q),
        .rdata_o(read_word)
    );

    // Hold the word read last cycle
    always_ff @(posedge clk) begin
      if (fresh_q) begin
        hold_q <= read_word;
      end
    end

    // Send the low sample on the even step, then the high one
    always_comb begin
      if (!phase_q) begin
        data_o = fresh_q ? read_word[Width-1:0] : hold_q[Width-1:0];
      end else begin
        data_o = hold_q[2*Width-1:Width];
      end
    end
  end

endmodule
