// fakeram7_256x256 simulation model

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  localparam int Depth = 256;
  localparam int Width = 256;

  logic [Width-1:0] mem[Depth];

  // Access the array
  // The macro leaves its read port undefined on a write, so the model drives X there.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
