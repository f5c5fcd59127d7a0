// Record burst engine

module cg_rec_axi #(
    parameter type axi_req_t = cg_pkg::cg_axi_wr_req_t,
    parameter type axi_rsp_t = cg_pkg::cg_axi_wr_rsp_t,
    parameter int unsigned MaxBursts = 8,
    localparam int NumRings = cg_pkg::NumRings,
    localparam int PtrWidth = cg_pkg::RingPtrWidth,
    localparam int UnitAddrWidth = cg_pkg::UnitAddrWidth,
    localparam int UnitsWidth = cg_pkg::RecUnitsWidth,
    localparam int DataWidth = cg_pkg::MemDataWidth
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         rec_valid_i,
    output logic                                         rec_ready_o,
    input  logic                                         rec_ring_i,
    input  logic     [  PtrWidth-1:0]                    rec_start_i,
    input  logic     [UnitsWidth-1:0]                    rec_units_i,
    input  logic     [  NumRings-1:0][UnitAddrWidth-1:0] base_i,
    input  logic     [  NumRings-1:0][     PtrWidth-1:0] last_i,
    input  logic                                         beat_valid_i,
    input  logic     [ DataWidth-1:0]                    beat_data_i,
    output logic                                         beat_ready_o,
    output axi_req_t                                     m_axi_req_o,
    input  axi_rsp_t                                     m_axi_rsp_i,
    output logic                                         done_o,
    output logic                                         done_ring_o,
    output logic     [UnitsWidth-1:0]                    done_units_o,
    output logic                                         done_ok_o,
    output logic                                         error_o,
    output logic                                         error_ring_o
);

  localparam int BeatWidth = 4;
  localparam int CountWidth = $clog2(MaxBursts + 1);
  localparam logic [7:0] LenOne = 8'd7;
  localparam logic [7:0] LenTwo = 8'd15;
  localparam logic [2:0] SizeBeat = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0010;
  localparam logic [5:0] PageLastUnit = 6'h3F;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [UnitAddrWidth-1:0] unit_addr_t;

  typedef struct packed {
    unit_addr_t addr;
    logic two;
  } aw_item_t;

  typedef struct packed {
    logic ring;
    logic last;
    logic [UnitsWidth-1:0] unit_count;
  } b_item_t;

  // Record being split into bursts
  logic active_q;
  logic load_q;
  logic ring_q;
  ptr_t unit_q;
  logic [UnitsWidth-1:0] left_q;
  logic [UnitsWidth-1:0] units_q;
  unit_addr_t addr_q;
  logic two;
  logic emit;
  logic record_end;
  logic wrap;
  ptr_t unit_next;
  unit_addr_t base;
  ptr_t last;

  // Burst queues
  aw_item_t aw_push;
  b_item_t b_push;
  aw_item_t aw_item;
  logic aw_empty;
  logic aw_full;
  logic w_two;
  logic w_empty;
  logic w_full;
  b_item_t b_item;
  logic b_empty;
  logic b_full;

  // Channel state
  logic [CountWidth-1:0] aw_ahead_q;
  logic [BeatWidth-1:0] beat_q;
  logic bready_q;
  logic fail_q;
  logic aw_fire;
  logic w_fire;
  logic w_last;
  logic b_fire;
  logic b_ok;

  // Split the record into bursts
  assign base        = base_i[ring_q];
  assign last        = last_i[ring_q];
  assign two         = left_q >= UnitsWidth'(2) && unit_q != last && addr_q[5:0] != PageLastUnit;
  assign emit        = active_q && !load_q && !aw_full && !w_full && !b_full;
  assign record_end  = left_q == (two ? UnitsWidth'(2) : UnitsWidth'(1));
  assign wrap        = unit_q == last || (two && unit_q + ptr_t'(1) == last);
  assign unit_next   = wrap ? '0 : unit_q + (two ? ptr_t'(2) : ptr_t'(1));
  assign rec_ready_o = !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      load_q   <= 1'b0;
      ring_q   <= 1'b0;
      unit_q   <= '0;
      left_q   <= '0;
      units_q  <= '0;
      addr_q   <= '0;
    end else begin
      if (rec_valid_i && !active_q) begin
        active_q <= 1'b1;
        load_q   <= 1'b1;
        ring_q   <= rec_ring_i;
        unit_q   <= rec_start_i;
        left_q   <= rec_units_i;
        units_q  <= rec_units_i;
      end

      // Find the first unit address
      if (load_q) begin
        load_q <= 1'b0;
        addr_q <= base + unit_addr_t'(unit_q);
      end

      // Step to the next burst
      if (emit) begin
        unit_q <= unit_next;
        left_q <= left_q - (two ? UnitsWidth'(2) : UnitsWidth'(1));
        addr_q <= wrap ? base : addr_q + (two ? unit_addr_t'(2) : unit_addr_t'(1));
        if (record_end) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  assign aw_push = '{addr: addr_q, two: two};
  assign b_push  = '{ring: ring_q, last: record_end, unit_count: units_q};

  // Queue the bursts for the three channels
  // The B queue holds every burst from its split to its response, so its depth bounds the
  // outstanding writes.
  cg_rec_fifo #(
      .item_t(aw_item_t),
      .Depth (2)
  ) u_aw_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (emit),
      .item_i (aw_push),
      .pop_i  (aw_fire),
      .item_o (aw_item),
      .empty_o(aw_empty),
      .full_o (aw_full)
  );

  cg_rec_fifo #(
      .item_t(logic),
      .Depth (MaxBursts)
  ) u_w_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (emit),
      .item_i (two),
      .pop_i  (w_fire && w_last),
      .item_o (w_two),
      .empty_o(w_empty),
      .full_o (w_full)
  );

  cg_rec_fifo #(
      .item_t(b_item_t),
      .Depth (MaxBursts)
  ) u_b_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (emit),
      .item_i (b_push),
      .pop_i  (b_fire),
      .item_o (b_item),
      .empty_o(b_empty),
      .full_o (b_full)
  );

  // Drive the write channels
  // A burst's beats wait for its AW handshake, because some interconnects stall W data that
  // arrives ahead of its address.
  always_comb begin
    m_axi_req_o         = '0;
    m_axi_req_o.awid    = '0;
    m_axi_req_o.awaddr  = {aw_item.addr, 6'b0};
    m_axi_req_o.awlen   = aw_item.two ? LenTwo : LenOne;
    m_axi_req_o.awsize  = SizeBeat;
    m_axi_req_o.awburst = BurstIncr;
    m_axi_req_o.awcache = CacheNormal;
    m_axi_req_o.awprot  = '0;
    m_axi_req_o.awvalid = !aw_empty;
    m_axi_req_o.wdata   = beat_data_i;
    m_axi_req_o.wstrb   = '1;
    m_axi_req_o.wlast   = w_last;
    m_axi_req_o.wvalid  = beat_valid_i && aw_ahead_q != '0;
    m_axi_req_o.bready  = bready_q;
  end

  assign aw_fire      = m_axi_req_o.awvalid && m_axi_rsp_i.awready;
  assign w_fire       = m_axi_req_o.wvalid && m_axi_rsp_i.wready;
  assign w_last       = beat_q == (w_two ? BeatWidth'(15) : BeatWidth'(7));
  assign b_fire       = m_axi_rsp_i.bvalid && bready_q;
  assign b_ok         = m_axi_rsp_i.bresp == cg_pkg::AxiRespOkay;
  assign beat_ready_o = w_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
      beat_q     <= '0;
      bready_q   <= 1'b0;
      fail_q     <= 1'b0;
    end else begin
      bready_q   <= 1'b1;
      aw_ahead_q <= aw_ahead_q + CountWidth'(aw_fire) - CountWidth'(w_fire && w_last);
      if (w_fire) begin
        beat_q <= w_last ? '0 : beat_q + 1'b1;
      end
      if (b_fire) begin
        fail_q <= b_item.last ? 1'b0 : fail_q | !b_ok;
      end
    end
  end

  // Report records and errors
  assign done_o       = b_fire && b_item.last;
  assign done_ring_o  = b_item.ring;
  assign done_units_o = b_item.unit_count;
  assign done_ok_o    = b_ok && !fail_q;
  assign error_o      = b_fire && !b_ok;
  assign error_ring_o = b_item.ring;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  logic [CountWidth:0] sva_outstanding_q;
  logic [7:0] sva_len_q[$];
  logic [7:0] sva_beats_q;

  // Track the bursts independently of the queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_outstanding_q <= '0;
      sva_beats_q       <= '0;
      sva_len_q.delete();
    end else begin
      sva_outstanding_q <= sva_outstanding_q + (CountWidth + 1)'(aw_fire) -
          (CountWidth + 1)'(b_fire);
      if (aw_fire) begin
        sva_len_q.push_back(m_axi_req_o.awlen);
      end
      if (w_fire) begin
        sva_beats_q <= m_axi_req_o.wlast ? '0 : sva_beats_q + 1'b1;
        if (m_axi_req_o.wlast && sva_len_q.size() != 0) begin
          void'(sva_len_q.pop_front());
        end
      end
    end
  end

  // Hold AW and W until ready, with a stable payload
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_req_o.awvalid && !m_axi_rsp_i.awready |=> m_axi_req_o.awvalid &&
                       $stable(
      m_axi_req_o.awaddr
  ) && $stable(
      m_axi_req_o.awlen
  ))
  else $error("AW withdrawn or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_req_o.wvalid && !m_axi_rsp_i.wready |=> m_axi_req_o.wvalid &&
                       $stable(
      m_axi_req_o.wdata
  ) && $stable(
      m_axi_req_o.wlast
  ))
  else $error("W withdrawn or changed before wready");

  // Send W only for a burst whose AW went out, and wlast on its last beat only
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> sva_len_q.size() != 0)
  else $error("W beat ahead of its AW");

  assert property (@(posedge clk) disable iff (!rst_n)
                   w_fire && sva_len_q.size() != 0 |->
                       m_axi_req_o.wlast == (sva_beats_q == sva_len_q[0]))
  else $error("wlast not on the last beat of the burst");

  // Cross no 4 KB boundary and no ring end
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_req_o.awvalid && m_axi_req_o.awlen == LenTwo |->
                       m_axi_req_o.awaddr[11:6] != PageLastUnit)
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk) disable iff (!rst_n) emit |-> unit_q <= last &&
                   (!two || unit_q != last))
  else $error("burst crosses the ring end");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_req_o.awvalid |-> m_axi_req_o.awlen == LenOne ||
                       m_axi_req_o.awlen == LenTwo)
  else $error("burst length other than one or two units");

  // Keep the outstanding writes within the limit, and take only owed responses
  assert property (@(posedge clk) disable iff (!rst_n)
                   sva_outstanding_q <= (CountWidth + 1)'(MaxBursts))
  else $error("more than %0d bursts outstanding", MaxBursts);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rsp_i.bvalid |-> !b_empty)
  else $error("write response without an outstanding burst");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rsp_i.bvalid |-> m_axi_rsp_i.bid == '0)
  else $error("write response with an ID that was never issued");

  // Keep a burst length for every burst whose AW went out ahead of its beats
  assert property (@(posedge clk) disable iff (!rst_n) aw_ahead_q != '0 |-> !w_empty)
  else $error("W burst without its length");

  // Take a new record only after the last one is split
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_i && !active_q |=> load_q)
  else $error("record descriptor lost");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
