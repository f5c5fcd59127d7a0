// Acquisition snapshot memory

module cg_acq_snap #(
    localparam int unsigned SampleBits  = cg_acq_pkg::SnapSampleBits,
    localparam int unsigned RowWidth    = cg_acq_pkg::SnapRowWidth,
    localparam int unsigned WordWidth   = cg_acq_pkg::SnapWordWidth,
    localparam int unsigned LengthWidth = cg_acq_pkg::SnapIndexWidth + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          arm_i,
    input  logic                          sample_valid_i,
    input  logic signed [ SampleBits-1:0] sample_i_i,
    input  logic signed [ SampleBits-1:0] sample_q_i,
    output logic        [LengthWidth-1:0] written_o,
    input  logic                          read_i,
    input  logic        [   RowWidth-1:0] read_row_i,
    output logic        [  WordWidth-1:0] read_data_o
);

  localparam int unsigned Lanes = WordWidth / (2 * SampleBits);
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned Depth = 2 ** RowWidth;

  logic [      Lanes-1:0][2*SampleBits-1:0] row_q;
  logic [LengthWidth-1:0]                   count_q;
  logic                                     write_q;
  logic [   RowWidth-1:0]                   write_row_q;
  logic [  WordWidth-1:0]                   write_word;

  // Collect four samples per row, I in the low nibble
  always_ff @(posedge clk) begin
    if (sample_valid_i) begin
      row_q[count_q[LaneWidth-1:0]] <= {sample_q_i, sample_i_i};
    end
  end

  // Count the samples and write each full row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      write_q     <= 1'b0;
      write_row_q <= '0;
    end else begin
      write_q <= sample_valid_i && count_q[LaneWidth-1:0] == LaneWidth'(Lanes - 1);
      if (arm_i) begin
        count_q <= '0;
      end else if (sample_valid_i) begin
        count_q <= count_q + 1'b1;
        write_row_q <= RowWidth'(count_q >> LaneWidth);
      end
    end
  end

  assign write_word = row_q;
  assign written_o  = count_q;

  cg_ram_sp #(
      .Depth(Depth),
      .Width(WordWidth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (write_q || read_i),
      .we_i   (write_q),
      .addr_i (write_q ? write_row_q : read_row_i),
      .wdata_i(write_word),
      .rdata_o(read_data_o)
  );

`ifndef SYNTHESIS
  // Write one row straight into its macro, for testbenches that preload a snapshot
  if (Depth != 16 * 2048) begin : gen_preload_check
    $error("cg_acq_snap: preload_row expects 16 macros of 2048 rows");
  end

  task automatic preload_row(input logic [RowWidth-1:0] row, input logic [WordWidth-1:0] word);
    logic [10:0] address;
    address = row[10:0];
    case (row[RowWidth-1:11])
      4'd0: u_ram.gen_row[0].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd1: u_ram.gen_row[1].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd2: u_ram.gen_row[2].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd3: u_ram.gen_row[3].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd4: u_ram.gen_row[4].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd5: u_ram.gen_row[5].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd6: u_ram.gen_row[6].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd7: u_ram.gen_row[7].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd8: u_ram.gen_row[8].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd9: u_ram.gen_row[9].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd10: u_ram.gen_row[10].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd11: u_ram.gen_row[11].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd12: u_ram.gen_row[12].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd13: u_ram.gen_row[13].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd14: u_ram.gen_row[14].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      4'd15: u_ram.gen_row[15].gen_col[0].gen_deep.u_macro.mem[address] = 39'(word);
      default: ;
    endcase
  endtask

  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Reads wait for the capture
  assert property (@(posedge clk) disable iff (!rst_n) !(write_q && read_i))
  else $error("cg_acq_snap: read during a row write");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
