// Round-robin dump arbiter

module cg_dump_arb #(
    parameter type dump_t = cg_pkg::cg_dump_t,
    localparam int NumInputs = cg_pkg::NumEngines
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  dump_t [NumInputs-1:0] in_i,
    input  logic  [NumInputs-1:0] in_valid_i,
    output logic  [NumInputs-1:0] in_ready_o,
    output dump_t                 out_o,
    output logic                  out_valid_o,
    input  logic                  out_ready_i
);

  localparam int IndexWidth = $clog2(NumInputs);
  localparam int DumpBits = $bits(dump_t);
  localparam logic [NumInputs-1:0] One = NumInputs'(1);
  localparam logic [NumInputs-1:0] Two = NumInputs'(2);
  localparam logic [IndexWidth:0] RoundLength = (IndexWidth + 1)'(NumInputs);

  logic                   load;
  logic  [ NumInputs-1:0] after_last;
  logic  [ NumInputs-1:0] request_high;
  logic  [ NumInputs-1:0] grant;
  logic  [IndexWidth-1:0] grant_index;
  dump_t                  selected;

  logic  [IndexWidth-1:0] last_q;
  logic                   out_valid_q;
  dump_t                  out_q;

  // Load when the output register is empty or drains this cycle
  assign load = ~out_valid_q | out_ready_i;

  // Grant the first request after the last winner
  assign after_last = ~((Two << last_q) - One);
  assign request_high = in_valid_i & after_last;
  assign grant = (request_high != '0) ? (request_high & (~request_high + One))
                                       : (in_valid_i & (~in_valid_i + One));

  assign in_ready_o = grant & {NumInputs{load}};

  // Select the granted record
  always_comb begin
    grant_index = '0;
    selected    = '0;
    for (int i = 0; i < NumInputs; i++) begin
      if (grant[i]) begin
        grant_index = IndexWidth'(i);
      end
      selected |= {DumpBits{grant[i]}} & DumpBits'(in_i[i]);
    end
  end

  // Register control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q      <= IndexWidth'(NumInputs - 1);
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= grant != '0;
      if (grant != '0) begin
        last_q <= grant_index;
      end
    end
  end

  // Register the record
  // The record is about a thousand bits wide and is qualified by out_valid_q, so it has no reset.
  always_ff @(posedge clk) begin
    if (load && grant != '0) begin
      out_q <= selected;
    end
  end

  assign out_o       = out_q;
  assign out_valid_o = out_valid_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Grant at most one input
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready_o))
  else $error("more than one dump input granted");

  // Grant only a waiting input
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready_o & ~in_valid_i) == '0)
  else $error("dump input granted without valid");

  // Hold the output until ready
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_ready_i |=>
                   out_valid_o && $stable(
      out_o
  ))
  else $error("dump output changed before ready");

  // Engines hold their dump until ready
  for (genvar i = 0; i < NumInputs; i++) begin : gen_input_check
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[i] && !in_ready_o[i] |=>
                     in_valid_i[i] && $stable(
        in_i[i]
    ))
    else $error("dump input %0d changed before ready", i);
  end

  // Serve a waiting input before any other input is served twice
  for (genvar i = 0; i < NumInputs; i++) begin : gen_fair_check
    logic [IndexWidth:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!in_valid_i[i] || in_ready_o[i]) begin
        passed_q <= '0;
      end else if (in_ready_o != '0) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed_q < RoundLength)
    else $error("dump input %0d starved", i);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
