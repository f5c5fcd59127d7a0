// Acquisition decimator front taps

module cg_acq_decim_front #(
    parameter int unsigned InWidth = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid_i,
    input  logic signed [InWidth-1:0] in_i_i,
    input  logic signed [InWidth-1:0] in_q_i,
    input  logic                      load_i,
    input  logic                      shift_i,
    output logic signed [InWidth-1:0] tap_i_o,
    output logic signed [InWidth-1:0] tap_q_o,
    output logic signed [InWidth-1:0] even_i_o,
    output logic signed [InWidth-1:0] even_q_o,
    output logic signed [InWidth-1:0] odd_i_o,
    output logic signed [InWidth-1:0] odd_q_o,
    output logic signed [InWidth-1:0] center_i_o,
    output logic signed [InWidth-1:0] center_q_o
);

  import cg_acq_pkg::DecimHalf;

  localparam int unsigned Taps = DecimHalf + 1;

  typedef struct packed {
    logic signed [InWidth-1:0] i;
    logic signed [InWidth-1:0] q;
  } pair_t;

  pair_t history_q[Taps];
  pair_t front_q  [DecimHalf];
  pair_t center_q;

  // Shift every input sample into taps 0 to 100
  // The history starts at zero, which stands for the samples before index 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < Taps; t++) begin
        history_q[t] <= '0;
      end
    end else if (in_valid_i) begin
      history_q[0] <= '{i: in_i_i, q: in_q_i};
      for (int t = 1; t < Taps; t++) begin
        history_q[t] <= history_q[t-1];
      end
    end
  end

  assign tap_i_o = history_q[DecimHalf].i;
  assign tap_q_o = history_q[DecimHalf].q;

  // Copy the front of the window and step it two taps at a time
  always_ff @(posedge clk) begin
    if (load_i) begin
      for (int t = 0; t < DecimHalf; t++) begin
        front_q[t] <= history_q[t];
      end
      center_q <= history_q[DecimHalf];
    end else if (shift_i) begin
      for (int t = 0; t < DecimHalf - 2; t++) begin
        front_q[t] <= front_q[t+2];
      end
    end
  end

  assign even_i_o   = front_q[0].i;
  assign even_q_o   = front_q[0].q;
  assign odd_i_o    = front_q[1].i;
  assign odd_q_o    = front_q[1].q;
  assign center_i_o = center_q.i;
  assign center_q_o = center_q.q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Load the window only in the cycle after its last sample
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> $past(in_valid_i))
  else $error("cg_acq_decim_front: window loaded without a new sample");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
