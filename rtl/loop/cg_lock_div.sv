// Restoring divider, one quotient bit per stage

module cg_lock_div #(
    parameter int Width    = 32,
    parameter int QuotBits = 17
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                valid_i,
    input  logic [   Width-1:0] num_i,
    input  logic [   Width-1:0] den_i,
    output logic [QuotBits-1:0] quot_o
);

  logic [QuotBits-1:0][Width:0] rem;
  logic [QuotBits-1:0][Width-1:0] den;
  logic [QuotBits:0][QuotBits-1:0] quot;
  logic [QuotBits-1:0] valid;

  assign valid[0] = valid_i;
  assign rem[0]   = {1'b0, num_i};
  assign den[0]   = den_i;
  assign quot[0]  = '0;

  for (genvar stage = 0; stage < QuotBits; stage++) begin : g_stage
    logic [Width+1:0] diff;
    logic take;

    // Subtract the divisor where it fits
    assign diff = {1'b0, rem[stage]} - {2'b00, den[stage]};
    assign take = !diff[Width+1];

    // Load a stage only behind a valid input, so the idle pipeline holds still
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quot[stage+1] <= '0;
      end else if (valid[stage]) begin
        quot[stage+1] <= {quot[stage][QuotBits-2:0], take};
      end
    end

    // Pass the remainder on to the next bit
    if (stage < QuotBits - 1) begin : g_next
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid[stage+1] <= 1'b0;
          rem[stage+1]   <= '0;
          den[stage+1]   <= '0;
        end else begin
          valid[stage+1] <= valid[stage];
          if (valid[stage]) begin
            rem[stage+1] <= (take ? diff[Width:0] : rem[stage]) << 1;
            den[stage+1] <= den[stage];
          end
        end
      end
    end
  end

  assign quot_o = quot[QuotBits];

endmodule
