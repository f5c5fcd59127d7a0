// Leading-zero normalizer

module cg_lock_norm #(
    parameter  int Width      = 32,
    localparam int CountWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] value_i,
    output logic [     Width-1:0] value_o,
    output logic [CountWidth-1:0] zeros_o
);

  logic [CountWidth:0][Width-1:0] value;

  assign value[CountWidth] = value_i;

  // Shift out the leading zeros by halving steps
  for (genvar level = CountWidth - 1; level >= 0; level--) begin : g_level
    localparam int Span = 1 << level;

    assign zeros_o[level] = value[level+1][Width-1-:Span] == '0;
    assign value[level]   = zeros_o[level] ? value[level+1] << Span : value[level+1];
  end

  assign value_o = value[0];

endmodule
