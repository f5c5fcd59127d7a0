// Reset synchronizer

module cg_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // Waive the mixed use of the released reset, which the FIFO and the assertions of every unit
  // also sample as data.
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] chain_q;
  // verilator lint_on SYNCASYNCNET

  // Assert at once, release through the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain_q[Stages-1];

`ifndef SYNTHESIS
  // Waive the synchronous sampling of the reset input by the release check.
  // verilator lint_off SYNCASYNCNET

  initial begin
    assert (Stages >= 2)
    else $fatal(1, "cg_reset_sync needs at least two stages");
  end

  // Release only after the whole chain has seen the input high
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, Stages))
  else $error("reset released early");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
