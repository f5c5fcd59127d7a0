// Acquisition detection test

module cg_acq_detect #(
    localparam int unsigned ValueWidth = cg_acq_pkg::CellValueWidth,
    localparam int unsigned NoiseWidth = cg_acq_pkg::NoiseWidth,
    localparam int unsigned CfarWidth  = cg_acq_pkg::CfarWidth,
    localparam int unsigned CellsWidth = cg_acq_pkg::CellCountWidth
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_i,
    input  logic [ValueWidth-1:0] value_i,
    input  logic [CellsWidth-1:0] cells_i,
    input  logic [ CfarWidth-1:0] cfar_i,
    input  logic [NoiseWidth-1:0] noise_i,
    output logic                  done_o,
    output logic                  detected_o
);

  localparam int unsigned SplitWidth = ValueWidth / 2;
  localparam int unsigned PeakWidth = ValueWidth + CellsWidth + 4;
  localparam int unsigned NoiseSplit = NoiseWidth / 2;
  localparam int unsigned LimitWidth = NoiseWidth + CfarWidth;

  logic [                                1:0] stage_q;
  logic [          SplitWidth+CellsWidth-1:0] peak_high_q;
  logic [          SplitWidth+CellsWidth-1:0] peak_low_q;
  logic [           NoiseSplit+CfarWidth-1:0] limit_high_q;
  logic [NoiseWidth-NoiseSplit+CfarWidth-1:0] limit_low_q;
  logic [                      PeakWidth-1:0] peak_q;
  logic [                     LimitWidth-1:0] limit_q;
  logic                                       nonzero_q;

  // Step the test along
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], start_i};
    end
  end

  // Form 16 V cells and CFAR noise from half-width products
  always_ff @(posedge clk) begin
    if (start_i) begin
      peak_high_q  <= value_i[ValueWidth-1:SplitWidth] * cells_i;
      peak_low_q   <= value_i[SplitWidth-1:0] * cells_i;
      limit_high_q <= noise_i[NoiseWidth-1:NoiseSplit] * cfar_i;
      limit_low_q  <= noise_i[NoiseSplit-1:0] * cfar_i;
      nonzero_q    <= value_i != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      peak_q  <= ((PeakWidth'(peak_high_q) << SplitWidth) + PeakWidth'(peak_low_q)) << 4;
      limit_q <= (LimitWidth'(limit_high_q) << NoiseSplit) + LimitWidth'(limit_low_q);
    end
  end

  // Compare, a zero peak is never detected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o     <= 1'b0;
      detected_o <= 1'b0;
    end else begin
      done_o <= stage_q[1];
      if (stage_q[1]) begin
        detected_o <= nonzero_q && LimitWidth'(peak_q) >= limit_q;
      end
    end
  end

endmodule
