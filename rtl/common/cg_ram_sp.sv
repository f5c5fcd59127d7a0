// Single-port RAM wrapper

module cg_ram_sp #(
    parameter  int unsigned Depth      = 2048,
    parameter  int unsigned Width      = 39,
    // Macro depth, 2048 (fakeram7_2048x39), 256 (fakeram7_256x256) or 64 (fakeram7_64x256)
    parameter  int unsigned MacroDepth = 2048,
    localparam int unsigned AddrWidth  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroWidth = (MacroDepth == 2048) ? 39 : 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned NumCols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = NumCols * MacroWidth;
  localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;

  // Check the macro tiling
  if (Depth == 0 || Width == 0) begin : gen_empty
    $error("cg_ram_sp: empty array %0d x %0d", Depth, Width);
  end
  if (NumRows * MacroDepth < Depth || PadWidth < Width) begin : gen_no_fit
    $error("cg_ram_sp: %0d x %0d does not fit %0d x %0d macros", Depth, Width, NumRows, NumCols);
  end
  if (MacroDepth != 2048 && MacroDepth != 256 && MacroDepth != 64) begin : gen_no_macro
    $error("cg_ram_sp: no macro of depth %0d", MacroDepth);
  end
  if (AddrWidth > MacroAddrWidth + RowWidth) begin : gen_addr_fit
    $error("cg_ram_sp: address of %0d bits exceeds the macro tiling", AddrWidth);
  end

  logic [MacroAddrWidth-1:0]               macro_addr;
  logic [      RowWidth-1:0]               row;
  logic [      PadWidth-1:0]               wdata_pad;
  logic [       NumRows-1:0][PadWidth-1:0] rdata_row;

  // Split the address into row and macro address
  if (NumRows > 1) begin : gen_rows
    assign macro_addr = addr_i[MacroAddrWidth-1:0];
    assign row = RowWidth'(addr_i >> MacroAddrWidth);
  end else begin : gen_one_row
    assign macro_addr = MacroAddrWidth'(addr_i);
    assign row = '0;
  end

  // Write zero to the spare bits
  assign wdata_pad = PadWidth'(wdata_i);

  // Place the macros
  for (genvar r = 0; r < NumRows; r++) begin : gen_row
    for (genvar c = 0; c < NumCols; c++) begin : gen_col
      if (MacroDepth == 64) begin : gen_shallow
        fakeram7_64x256 u_macro (
            .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (req_i && (row == RowWidth'(r)))
        );
      end else if (MacroDepth == 256) begin : gen_middle
        fakeram7_256x256 u_macro (
            .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (req_i && (row == RowWidth'(r)))
        );
      end else begin : gen_deep
        fakeram7_2048x39 u_macro (
            .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (we_i),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (req_i && (row == RowWidth'(r)))
        );
      end
    end
  end

  // Select the row read in the last cycle
  if (NumRows > 1) begin : gen_row_select
    logic [RowWidth-1:0] row_q;
    logic [2**RowWidth-1:0][PadWidth-1:0] rdata_span;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_span = ($bits(rdata_span))'(rdata_row);
    assign rdata_o = rdata_span[row_q][Width-1:0];
  end else begin : gen_row_direct
    assign rdata_o = rdata_row[0][Width-1:0];
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Access inside the array
  if (Depth < 2 ** AddrWidth) begin : gen_range_check
    assert property (@(posedge clk) disable iff (!rst_n) req_i |-> addr_i < AddrWidth'(Depth))
    else $error("cg_ram_sp: address %0d beyond depth %0d", addr_i, Depth);
  end

  // Known controls
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      req_i
  ) && !(req_i && $isunknown(
      {we_i, addr_i}
  )))
  else $error("cg_ram_sp: unknown request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
