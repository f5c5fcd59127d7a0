// Record writer ring harness

module cg_fv_rec #(
    parameter int MaxBursts = 2,
    parameter int DumpDepth = 4,
    localparam int MaxUnits = 8,
    localparam int UnitWidth = $clog2(MaxUnits)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] base_i,
    input logic [2:0] size_i,
    input logic       fire_i,
    input logic [1:0] host_op_i,
    input logic       awready_i,
    input logic       wready_i,
    input logic       bvalid_i,
    input logic       berror_i
);

  import cg_pkg::*;

  localparam int PtrWidth = RingPtrWidth;
  localparam int QueueDepth = 4;
  localparam int QueueWidth = $clog2(QueueDepth);
  localparam logic [7:0] RegBaseLo = 8'h40;
  localparam logic [7:0] RegSize = 8'h48;
  localparam logic [7:0] RegRead = 8'h50;
  localparam logic [7:0] RegCtrl = 8'h58;
  localparam logic [7:0] RegDumpRecLo = 8'h84;
  localparam logic [1:0] HostIdle = 2'd0;
  localparam logic [1:0] HostStop = 2'd1;
  localparam logic [1:0] HostStart = 2'd2;
  localparam logic [1:0] HostRead = 2'd3;
  localparam logic [UnitAddrWidth-1:0] PageUnits = UnitAddrWidth'(64);

  typedef logic [PtrWidth-1:0] ptr_t;

  // Host side
  cg_reg_req_t req;
  cg_reg_req_t req_q;
  logic held_q;
  cg_reg_rsp_t rsp;
  logic [2:0] setup_q;
  logic [UnitAddrWidth-1:0] base_q;
  ptr_t size_q;
  logic start_write_q;

  // Memory side
  cg_axi_wr_req_t axi_req;
  cg_axi_wr_rsp_t axi_rsp;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [QueueWidth:0] aw_count_q;
  logic [QueueWidth:0] w_count_q;
  logic [QueueDepth-1:0][UnitWidth-1:0] unit_q;
  logic [QueueDepth-1:0] two_q;
  logic [QueueWidth-1:0] head_q;
  logic [QueueWidth-1:0] tail_q;
  logic [MaxUnits-1:0] durable_q;
  logic [UnitAddrWidth-1:0] aw_offset;
  logic [UnitWidth-1:0] aw_unit;
  logic aw_two;

  // Ring state
  ptr_t write_ptr;
  ptr_t read_ptr;
  ptr_t last_write_q;
  logic moved;
  logic [MaxUnits-1:0] passed;
  logic [MaxUnits-1:0] unread;
  logic [MaxUnits-1:0] aw_units;
  logic stopped_q;
  logic restart;
  logic drop;
  logic [31:0] drops;
  logic [31:0] last_drops_q;
  logic dropped_q;

  logic pointer_ok;
  logic page_ok;
  logic end_ok;
  logic unread_ok;
  logic count_ok;
  logic stop_ok;

  // Fix the ring in reset, inside one 4 KB page
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= PageUnits + UnitAddrWidth'(base_i);
      size_q <= ptr_t'(size_i[1:0]) + ptr_t'(2);
    end
  end

  // Set up ring 1 and dump records, then stop, start or read everything on request
  always_comb begin
    req       = '0;
    req.valid = 1'b1;
    req.write = 1'b1;
    unique case (setup_q)
      3'd0: begin
        req.addr  = HostAddrWidth'(RegBaseLo);
        req.wdata = {base_q[25:0], 6'b0};
      end
      3'd1: begin
        req.addr  = HostAddrWidth'(RegSize);
        req.wdata = 32'(size_q);
      end
      3'd2: begin
        req.addr  = HostAddrWidth'(RegCtrl);
        req.wdata = 32'd1;
      end
      3'd3: begin
        req.addr  = HostAddrWidth'(RegDumpRecLo);
        req.wdata = 32'd1;
      end
      default: begin
        req.valid = host_op_i != HostIdle;
        req.addr  = HostAddrWidth'(host_op_i == HostRead ? RegRead : RegCtrl);
        req.wdata = host_op_i == HostRead ? 32'(write_ptr) : 32'(host_op_i == HostStart);
      end
    endcase
    if (held_q) begin
      req = req_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      req_q   <= '0;
      setup_q <= '0;
    end else begin
      held_q <= req.valid && !rsp.ready;
      req_q  <= req;
      if (rsp.ready && setup_q != 3'd4) begin
        setup_q <= setup_q + 1'b1;
      end
    end
  end

  // Answer bursts in order, each after its address and last beat
  assign axi_rsp.awready = awready_i;
  assign axi_rsp.wready = wready_i;
  assign axi_rsp.bid = '0;
  assign axi_rsp.bvalid = bvalid_i && aw_count_q != '0 && w_count_q != '0;
  assign axi_rsp.bresp = berror_i ? AxiRespSlvErr : AxiRespOkay;

  assign aw_fire = axi_req.awvalid && axi_rsp.awready;
  assign w_fire = axi_req.wvalid && axi_rsp.wready && axi_req.wlast;
  assign b_fire = axi_rsp.bvalid && axi_req.bready;

  // Keep the other sources quiet
  // verilator lint_off PINCONNECTEMPTY
  cg_rec_writer #(
      .DumpDepth(DumpDepth),
      .MaxBursts(MaxBursts)
  ) u_rec (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_req_i         (req),
      .reg_rsp_o         (rsp),
      .m_axi_req_o       (axi_req),
      .m_axi_rsp_i       (axi_rsp),
      .dump_i            ('0),
      .dump_fire_i       (fire_i),
      .meas_full_i       (1'b0),
      .meas_sample_i     ('0),
      .meas_release_o    (),
      .meas_release_ack_i(1'b0),
      .meas_owned_o      (),
      .meas_rd_valid_o   (),
      .meas_rd_slot_o    (),
      .meas_rd_data_i    ('0),
      .mark_valid_i      ('0),
      .mark_i            ('0),
      .acq_valid_i       (1'b0),
      .acq_i             ('0),
      .acq_taken_o       (),
      .written_evt_o     (),
      .threshold_evt_o   (),
      .error_evt_o       (),
      .drop_evt_o        ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Follow the bursts and mark the units whose response has come back
  assign aw_offset = axi_req.awaddr[MemAddrWidth-1:6] - base_q;
  assign aw_unit = UnitWidth'(aw_offset);
  assign aw_two = axi_req.awlen == 8'd15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      unit_q     <= '0;
      two_q      <= '0;
      durable_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + (QueueWidth + 1)'(aw_fire) - (QueueWidth + 1)'(b_fire);
      w_count_q  <= w_count_q + (QueueWidth + 1)'(w_fire) - (QueueWidth + 1)'(b_fire);
      if (aw_fire) begin
        unit_q[tail_q] <= aw_unit;
        two_q[tail_q]  <= aw_two;
        tail_q         <= tail_q + 1'b1;
        durable_q      <= durable_q & ~aw_units;
      end
      if (b_fire) begin
        head_q <= head_q + 1'b1;
        if (axi_rsp.bresp == AxiRespOkay) begin
          durable_q[unit_q[head_q]] <= 1'b1;
          if (two_q[head_q]) begin
            durable_q[unit_q[head_q]+1'b1] <= 1'b1;
          end
        end
      end
    end
  end

  // Find the units a pointer move passes and the units not yet read
  assign write_ptr = u_rec.u_regs.write_q[1];
  assign read_ptr = u_rec.u_regs.read_q[1];
  assign moved = write_ptr != last_write_q && !start_write_q;

  always_comb begin
    for (int k = 0; k < MaxUnits; k++) begin
      passed[k] = last_write_q <= write_ptr
          ? ptr_t'(k) >= last_write_q && ptr_t'(k) < write_ptr
          : (ptr_t'(k) >= last_write_q && ptr_t'(k) < size_q) || ptr_t'(k) < write_ptr;
      unread[k] = read_ptr <= write_ptr
          ? ptr_t'(k) >= read_ptr && ptr_t'(k) < write_ptr
          : (ptr_t'(k) >= read_ptr && ptr_t'(k) < size_q) || ptr_t'(k) < write_ptr;
      aw_units[k] = ptr_t'(k) == ptr_t'(aw_unit) || (aw_two && ptr_t'(k) == ptr_t'(aw_unit) + 1'b1);
    end
  end

  // Track a stop by an error response until the host starts the ring again
  // The ring is enabled at the edge that raises the answer, so the answer cycle already runs.
  assign restart = rsp.ready && !rsp.error && req.write && req.addr[7:0] == RegCtrl && req.wdata[0];
  assign drop = u_rec.drop && u_rec.drop_ring;
  assign drops = u_rec.u_regs.drops_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q  <= '0;
      start_write_q <= 1'b0;
      stopped_q     <= 1'b0;
      last_drops_q  <= '0;
      dropped_q     <= 1'b0;
    end else begin
      last_write_q  <= write_ptr;
      start_write_q <= req.valid && !held_q && req.addr[7:0] inside {RegBaseLo, RegSize};
      if (b_fire && axi_rsp.bresp != AxiRespOkay) begin
        stopped_q <= 1'b1;
      end else if (restart) begin
        stopped_q <= 1'b0;
      end
      last_drops_q <= drops;
      dropped_q    <= drop;
    end
  end

  // Move the pointer only over answered units
  assign pointer_ok = !moved || (passed & ~durable_q) == '0;

  // Keep every burst inside its 4 KB page and its ring
  assign page_ok = !axi_req.awvalid || !aw_two || axi_req.awaddr[11:6] != 6'h3F;
  assign end_ok = !axi_req.awvalid ||
      aw_offset + (aw_two ? UnitAddrWidth'(2) : UnitAddrWidth'(1)) <= UnitAddrWidth'(size_q);

  // Never write over a unit the host has not read, and count every drop
  assign unread_ok = !aw_fire || (aw_units & unread) == '0;
  assign count_ok = !dropped_q || drops == last_drops_q + 1'b1 || drops == '1;

  // Keep a stopped ring stopped, with its pointer still
  assign stop_ok = !stopped_q || restart ||
      (!u_rec.u_regs.enable_q[1] && !moved && !u_rec.reserve);

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk) started_q || !rst_n);

  assert property (@(posedge clk) !rst_n || pointer_ok);
  assert property (@(posedge clk) !rst_n || page_ok);
  assert property (@(posedge clk) !rst_n || end_ok);
  assert property (@(posedge clk) !rst_n || unread_ok);
  assert property (@(posedge clk) !rst_n || count_ok);
  assert property (@(posedge clk) !rst_n || stop_ok);
`else
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  assert property (@(posedge clk) disable iff (!rst_n) moved |-> pointer_ok)
  else $error("write pointer passed a unit without its response");

  assert property (@(posedge clk) disable iff (!rst_n) axi_req.awvalid |-> page_ok && end_ok)
  else $error("burst crosses a 4 KB boundary or the ring end");

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> unread_ok)
  else $error("burst over a unit not yet read");

  assert property (@(posedge clk) disable iff (!rst_n) drop |=> count_ok)
  else $error("dropped record not counted");

  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> stop_ok)
  else $error("stopped ring moved or restarted");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
