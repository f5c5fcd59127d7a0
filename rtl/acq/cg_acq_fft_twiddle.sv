// FFT twiddle multiplier

module cg_acq_fft_twiddle #(
    parameter int unsigned Span          = 16,
    parameter int unsigned InWidth       = 16,
    parameter int unsigned OutWidth      = 16,
    parameter int unsigned Shift         = 15,
    parameter int unsigned StartPosition = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  step_i,
    input  logic                  restart_i,
    input  logic                  inverse_i,
    input  logic [ 2*InWidth-1:0] data_i,
    output logic                  inverse_o,
    output logic [2*OutWidth-1:0] data_o
);

  import cg_acq_twiddle_pkg::TwiddleWidth;
  import cg_acq_twiddle_pkg::TwiddleCos;
  import cg_acq_twiddle_pkg::TwiddleSin;

  localparam int unsigned PositionWidth = cg_acq_pkg::FftLog;
  localparam int unsigned Points = cg_acq_pkg::FftPoints;
  localparam int unsigned QuarterLog = $clog2(Span / 4);
  localparam int unsigned SpanShift = $clog2(Points / Span);
  localparam int unsigned OctantWidth = PositionWidth - 3;
  localparam int unsigned ProductWidth = InWidth + TwiddleWidth;
  localparam int unsigned DataDelay = 4;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned Bias = 2 ** (Shift - 1);
  localparam int unsigned Entries = ((cg_acq_twiddle_pkg::TwiddleEntries - 1) >> SpanShift) + 1;
  localparam int unsigned ChunkLog = 7;
  localparam int unsigned ChunkEntries = 2 ** ChunkLog;
  localparam int unsigned Chunks = (Entries + ChunkEntries - 1) / ChunkEntries;

  typedef logic [TwiddleWidth-1:0] chunk_t[ChunkEntries];

  function automatic chunk_t chunk_values(int chunk, bit sine);
    chunk_t values;
    for (int i = 0; i < ChunkEntries; i++) begin
      int unsigned index = (chunk * ChunkEntries + i) << SpanShift;
      if (index < cg_acq_twiddle_pkg::TwiddleEntries) begin
        values[i] = sine ? TwiddleSin[index] : TwiddleCos[index];
      end else begin
        values[i] = '0;
      end
    end
    return values;
  endfunction

  logic        [PositionWidth-1:0]                position_q;
  logic                                           inverse_q;
  logic                                           frame_inverse;
  logic        [   QuarterLog-1:0]                inner;
  logic        [              1:0]                segment;
  logic        [              1:0]                column;
  logic        [PositionWidth-1:0]                exponent;
  logic        [PositionWidth-1:0]                index_q;
  logic        [              1:0]                quadrant_q;
  logic                                           mirror_q;
  logic        [    OctantWidth:0]                address_q;
  logic        [              1:0]                quadrant_rom_q;
  logic                                           mirror_rom_q;
  logic signed [ TwiddleWidth-1:0]                rom_cos_q;
  logic signed [ TwiddleWidth-1:0]                rom_sin_q;
  logic signed [ TwiddleWidth-1:0]                octant_cos;
  logic signed [ TwiddleWidth-1:0]                octant_sin;
  logic signed [ TwiddleWidth-1:0]                cos_q;
  logic signed [ TwiddleWidth-1:0]                sin_q;
  logic        [    DataDelay-1:0]                inverse_line_q;
  logic        [    DataDelay-1:0][2*InWidth-1:0] data_line_q;
  logic signed [      InWidth-1:0]                in_re;
  logic signed [      InWidth-1:0]                in_im;
  logic signed [ ProductWidth-1:0]                re_cos_q;
  logic signed [ ProductWidth-1:0]                im_sin_q;
  logic signed [ ProductWidth-1:0]                re_sin_q;
  logic signed [ ProductWidth-1:0]                im_cos_q;
  logic                                           inverse_product_q;
  logic                                           inverse_sum_q;
  logic signed [     SumWidth-1:0]                sum_re_q;
  logic signed [     SumWidth-1:0]                sum_im_q;

  // Count the frame position at the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= PositionWidth'(StartPosition);
      inverse_q  <= 1'b0;
    end else if (restart_i) begin
      position_q <= PositionWidth'(StartPosition);
    end else if (step_i) begin
      position_q <= position_q + 1'b1;
      if (position_q == '0) begin
        inverse_q <= inverse_i;
      end
    end
  end

  assign frame_inverse = (position_q == '0) ? inverse_i : inverse_q;

  // Form the exponent from the inner index and the bit-reversed segment
  assign inner = position_q[QuarterLog-1:0];
  assign segment = position_q[QuarterLog+:2];
  assign column = {segment[0], segment[1]};
  always_comb begin
    unique case (column)
      2'd0: exponent = '0;
      2'd1: exponent = PositionWidth'(inner);
      2'd2: exponent = PositionWidth'({inner, 1'b0});
      default: exponent = PositionWidth'(inner) + PositionWidth'({inner, 1'b0});
    endcase
  end

  // Register the table index
  always_ff @(posedge clk) begin
    if (step_i) begin
      index_q <= exponent << SpanShift;
    end
  end

  // Fold the angle into the first octant
  always_ff @(posedge clk) begin
    if (step_i) begin
      quadrant_q <= index_q[PositionWidth-1-:2];
      mirror_q   <= index_q[PositionWidth-3];
      address_q  <= index_q[PositionWidth-3] ? -index_q[OctantWidth:0] : index_q[OctantWidth:0];
    end
  end

  // Read the table
  // The table is cut into chunks of at most 4,096 bits because the flow
  // refuses larger memories, and it keeps only the entries this stage uses.
  logic [OctantWidth:0] entry;
  logic [Chunks-1:0][TwiddleWidth-1:0] chunk_cos;
  logic [Chunks-1:0][TwiddleWidth-1:0] chunk_sin;

  assign entry = address_q >> SpanShift;

  for (genvar c = 0; c < Chunks; c++) begin : gen_chunk
    localparam chunk_t ChunkCos = chunk_values(c, 1'b0);
    localparam chunk_t ChunkSin = chunk_values(c, 1'b1);

    assign chunk_cos[c] = ChunkCos[entry[ChunkLog-1:0]];
    assign chunk_sin[c] = ChunkSin[entry[ChunkLog-1:0]];
  end

  always_ff @(posedge clk) begin
    if (step_i) begin
      rom_cos_q <= chunk_cos[entry>>ChunkLog];
      rom_sin_q <= chunk_sin[entry>>ChunkLog];
      quadrant_rom_q <= quadrant_q;
      mirror_rom_q <= mirror_q;
    end
  end

  // Unfold the octant and the quadrant
  assign octant_cos = mirror_rom_q ? rom_sin_q : rom_cos_q;
  assign octant_sin = mirror_rom_q ? rom_cos_q : rom_sin_q;
  always_ff @(posedge clk) begin
    if (step_i) begin
      unique case (quadrant_rom_q)
        2'd0: begin
          cos_q <= octant_cos;
          sin_q <= octant_sin;
        end
        2'd1: begin
          cos_q <= -octant_sin;
          sin_q <= octant_cos;
        end
        2'd2: begin
          cos_q <= -octant_cos;
          sin_q <= -octant_sin;
        end
        default: begin
          cos_q <= octant_sin;
          sin_q <= -octant_cos;
        end
      endcase
    end
  end

  // Delay the data to meet its twiddle
  always_ff @(posedge clk) begin
    if (step_i) begin
      data_line_q <= {data_line_q[DataDelay-2:0], data_i};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_line_q <= '0;
    end else if (step_i) begin
      inverse_line_q <= {inverse_line_q[DataDelay-2:0], frame_inverse};
    end
  end

  // Multiply
  assign in_re = $signed(data_line_q[DataDelay-1][2*InWidth-1:InWidth]);
  assign in_im = $signed(data_line_q[DataDelay-1][InWidth-1:0]);
  always_ff @(posedge clk) begin
    if (step_i) begin
      re_cos_q <= ProductWidth'(in_re * cos_q);
      im_sin_q <= ProductWidth'(in_im * sin_q);
      re_sin_q <= ProductWidth'(in_re * sin_q);
      im_cos_q <= ProductWidth'(in_im * cos_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_product_q <= 1'b0;
      inverse_sum_q <= 1'b0;
      inverse_o <= 1'b0;
    end else if (step_i) begin
      inverse_product_q <= inverse_line_q[DataDelay-1];
      inverse_sum_q <= inverse_product_q;
      inverse_o <= inverse_sum_q;
    end
  end

  // Combine with cos - j sin, or cos + j sin in an inverse frame, and add the rounding bias
  always_ff @(posedge clk) begin
    if (step_i) begin
      if (inverse_product_q) begin
        sum_re_q <= SumWidth'(re_cos_q) - SumWidth'(im_sin_q) + SumWidth'(Bias);
        sum_im_q <= SumWidth'(im_cos_q) + SumWidth'(re_sin_q) + SumWidth'(Bias);
      end else begin
        sum_re_q <= SumWidth'(re_cos_q) + SumWidth'(im_sin_q) + SumWidth'(Bias);
        sum_im_q <= SumWidth'(im_cos_q) - SumWidth'(re_sin_q) + SumWidth'(Bias);
      end
    end
  end

  // Shift and saturate
  always_ff @(posedge clk) begin
    if (step_i) begin
      data_o <= {
        OutWidth'(cg_acq_pkg::saturate(48'(sum_re_q >>> Shift), OutWidth)),
        OutWidth'(cg_acq_pkg::saturate(48'(sum_im_q >>> Shift), OutWidth))
      };
    end
  end

endmodule
