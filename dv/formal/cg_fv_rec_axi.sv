// Record burst harness

module cg_fv_rec_axi #(
    parameter int MaxBursts = 2,
    localparam int PtrWidth = cg_pkg::RingPtrWidth,
    localparam int UnitAddrWidth = cg_pkg::UnitAddrWidth,
    localparam int UnitsWidth = cg_pkg::RecUnitsWidth
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              5:0] base_i,
    input logic [              4:0] last_i,
    input logic                     offer_i,
    input logic                     ring_i,
    input logic [              4:0] start_i,
    input logic [              4:0] units_i,
    input logic                     beat_i,
    input logic                     awready_i,
    input logic                     wready_i,
    input logic                     bvalid_i,
    input logic                     berror_i
);

  import cg_pkg::*;

  localparam int CountWidth = 3;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [UnitAddrWidth-1:0] unit_addr_t;

  unit_addr_t base_q;
  ptr_t last_q;
  logic held_q;
  logic beat_held_q;
  logic beat_valid;
  logic rec_valid;
  logic rec_ready;
  logic rec_ring;
  ptr_t rec_start;
  logic [UnitsWidth-1:0] rec_units;
  logic ring_q;
  ptr_t start_q;
  logic [UnitsWidth-1:0] units_q;

  cg_axi_wr_req_t axi_req;
  cg_axi_wr_rsp_t axi_rsp;
  logic beat_ready;
  logic done;
  logic done_ring;
  logic [UnitsWidth-1:0] done_units;
  logic done_ok;
  logic error;
  logic error_ring;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [CountWidth-1:0] aw_count_q;
  logic [CountWidth-1:0] w_count_q;
  logic [1:0][1:0] burst_units_q;
  logic head_q;
  logic tail_q;
  logic [3:0][UnitsWidth-1:0] record_units_q;
  logic [1:0] record_head_q;
  logic [1:0] record_tail_q;
  logic [UnitsWidth-1:0] units_now;
  logic [UnitsWidth:0] acked_q;
  logic [UnitsWidth:0] acked;
  logic failed_q;
  unit_addr_t aw_offset;
  logic aw_two;

  logic page_ok;
  logic end_ok;
  logic done_ok_units;
  logic done_ok_status;

  // Fix the ring layout in reset, so a ring of up to 32 units may cross a 4 KB page
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= unit_addr_t'(64) + unit_addr_t'(base_i);
      last_q <= ptr_t'(last_i);
    end
  end

  // Offer records that start inside the ring, and hold each until taken
  always_comb begin
    rec_valid = held_q || offer_i;
    rec_ring  = held_q ? ring_q : ring_i;
    rec_start = held_q ? start_q : (ptr_t'(start_i) > last_q ? ptr_t'(0) : ptr_t'(start_i));
    rec_units = held_q ? units_q : (units_i == '0 ? UnitsWidth'(1) : units_i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      ring_q  <= 1'b0;
      start_q <= '0;
      units_q <= '0;
    end else begin
      held_q  <= rec_valid && !rec_ready;
      ring_q  <= rec_ring;
      start_q <= rec_start;
      units_q <= rec_units;
    end
  end

  // Hold a beat until it is taken, as the record builder does
  assign beat_valid = beat_held_q || beat_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_held_q <= 1'b0;
    end else begin
      beat_held_q <= beat_valid && !beat_ready;
    end
  end

  // Answer bursts in order, each after its address and last beat
  assign axi_rsp.awready = awready_i;
  assign axi_rsp.wready = wready_i;
  assign axi_rsp.bid = '0;
  assign axi_rsp.bvalid = bvalid_i && aw_count_q != '0 && w_count_q != '0;
  assign axi_rsp.bresp = berror_i ? AxiRespSlvErr : AxiRespOkay;

  cg_rec_axi #(
      .MaxBursts(MaxBursts)
  ) u_axi (
      .clk         (clk),
      .rst_n       (rst_n),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_ring_i  (rec_ring),
      .rec_start_i (rec_start),
      .rec_units_i (rec_units),
      .base_i      ({base_q, base_q}),
      .last_i      ({last_q, last_q}),
      .beat_valid_i(beat_valid),
      .beat_data_i ('0),
      .beat_ready_o(beat_ready),
      .m_axi_req_o (axi_req),
      .m_axi_rsp_i (axi_rsp),
      .done_o      (done),
      .done_ring_o (done_ring),
      .done_units_o(done_units),
      .done_ok_o   (done_ok),
      .error_o     (error),
      .error_ring_o(error_ring)
  );

  assign aw_fire = axi_req.awvalid && axi_rsp.awready;
  assign w_fire = axi_req.wvalid && axi_rsp.wready && axi_req.wlast;
  assign b_fire = axi_rsp.bvalid && axi_req.bready;
  assign aw_offset = axi_req.awaddr[MemAddrWidth-1:6] - base_q;
  assign aw_two = axi_req.awlen == 8'd15;

  // Queue the records until their last response
  assign units_now = record_units_q[record_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_units_q <= '0;
      record_head_q  <= '0;
      record_tail_q  <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        record_units_q[record_tail_q] <= rec_units;
        record_tail_q                 <= record_tail_q + 1'b1;
      end
      if (done) begin
        record_head_q <= record_head_q + 1'b1;
      end
    end
  end

  // Add up the units of the answered bursts of the current record
  assign acked = acked_q + (UnitsWidth + 1)'(burst_units_q[head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q    <= '0;
      w_count_q     <= '0;
      burst_units_q <= '0;
      head_q        <= 1'b0;
      tail_q        <= 1'b0;
      acked_q       <= '0;
      failed_q      <= 1'b0;
    end else begin
      aw_count_q <= aw_count_q + CountWidth'(aw_fire) - CountWidth'(b_fire);
      w_count_q  <= w_count_q + CountWidth'(w_fire) - CountWidth'(b_fire);
      if (aw_fire) begin
        burst_units_q[tail_q] <= aw_two ? 2'd2 : 2'd1;
        tail_q                <= ~tail_q;
      end
      if (b_fire) begin
        head_q   <= ~head_q;
        acked_q  <= done ? '0 : acked;
        failed_q <= done ? 1'b0 : failed_q || axi_rsp.bresp != AxiRespOkay;
      end
    end
  end

  // Keep every burst inside its 4 KB page and its ring
  assign page_ok = !axi_req.awvalid || !aw_two || axi_req.awaddr[11:6] != 6'h3F;
  assign end_ok = !axi_req.awvalid ||
      aw_offset + (aw_two ? unit_addr_t'(2) : unit_addr_t'(1)) <= unit_addr_t'(last_q) + 1'b1;

  // Finish a record only with the response of its last unit, and only OKAY if every one was
  assign done_ok_units = !b_fire ||
      (done == (acked == (UnitsWidth + 1)'(units_now)) && (!done || done_units == units_now));
  assign done_ok_status = !done || done_ok == (!failed_q && axi_rsp.bresp == AxiRespOkay);

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);

  assert property (@(posedge clk) !rst_n || page_ok);
  assert property (@(posedge clk) !rst_n || end_ok);
  assert property (@(posedge clk) !rst_n || done_ok_units);
  assert property (@(posedge clk) !rst_n || done_ok_status);
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  assert property (@(posedge clk) disable iff (!rst_n) axi_req.awvalid |-> page_ok && end_ok)
  else $error("burst crosses a 4 KB boundary or the ring end");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> done_ok_units)
  else $error("record finished before or after its last response");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_ok_status)
  else $error("record status disagrees with its responses");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
