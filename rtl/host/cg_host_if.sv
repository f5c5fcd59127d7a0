// AXI4-Lite host interface

module cg_host_if #(
    parameter  type axil_req_t = cg_pkg::cg_axil_req_t,
    parameter  type axil_rsp_t = cg_pkg::cg_axil_rsp_t,
    parameter  type reg_req_t  = cg_pkg::cg_reg_req_t,
    parameter  type reg_rsp_t  = cg_pkg::cg_reg_rsp_t,
    localparam int  NumEngines = cg_pkg::NumEngines
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Waive awprot and arprot, which the register map ignores.
    // verilator lint_off UNUSEDSIGNAL
    input  axil_req_t                       s_axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t                       s_axil_rsp_o,
    output reg_req_t                        tb_req_o,
    input  reg_rsp_t                        tb_rsp_i,
    output reg_req_t                        fe_req_o,
    input  reg_rsp_t                        fe_rsp_i,
    output reg_req_t  [     NumEngines-1:0] eng_req_o,
    input  reg_rsp_t  [     NumEngines-1:0] eng_rsp_i,
    output reg_req_t  [     NumEngines-1:0] cm_req_o,
    input  reg_rsp_t  [     NumEngines-1:0] cm_rsp_i,
    output reg_req_t                        ring_req_o,
    input  reg_rsp_t                        ring_rsp_i,
    output reg_req_t                        loop_req_o,
    input  reg_rsp_t                        loop_rsp_i,
    output reg_req_t                        coef_req_o,
    input  reg_rsp_t                        coef_rsp_i,
    output reg_req_t                        acq_req_o,
    input  reg_rsp_t                        acq_rsp_i,
    input  logic      [cg_pkg::IrqBits-1:0] irq_evt_i,
    output logic                            irq_o
);

  localparam int AddrWidth = cg_pkg::HostAddrWidth;
  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int StrbWidth = DataWidth / 8;
  localparam int NumSlots = cg_pkg::NumSlots;

  // Address blocks
  localparam int PageWidth = 12;
  localparam logic [PageWidth-1:0] PageGlobal = 12'h000;
  localparam logic [PageWidth-1:0] PageTimebase = 12'h001;
  localparam logic [PageWidth-1:0] PageFrontend = 12'h002;
  localparam logic [PageWidth-1:0] PageRing = 12'h003;
  localparam logic [PageWidth-1:0] PageLoop = 12'h004;
  localparam logic [PageWidth-1:0] PageAcq = 12'h005;
  localparam int ChanEngineLsb = 12;
  localparam int ChanSlotLsb = 8;
  localparam int CodeEngineLsb = 16;
  localparam int CodeSlotLsb = 12;
  localparam int SlotFieldWidth = 4;
  localparam int ChanEngineWidth = AddrWidth - ChanEngineLsb;
  localparam int CodeEngineWidth = AddrWidth - CodeEngineLsb;
  localparam logic [ChanEngineWidth-1:0] ChanFirst = 8'h10;
  localparam logic [ChanEngineWidth-1:0] CoefFirst = 8'h30;
  localparam logic [ChanEngineWidth-1:0] LoopFirst = 8'h40;
  localparam logic [CodeEngineWidth-1:0] CodeFirst = 4'h8;
  localparam logic [SlotFieldWidth-1:0] SlotLimit = SlotFieldWidth'(NumSlots);

  // Register bus targets
  localparam int TargetGlobal = 0;
  localparam int TargetTimebase = 1;
  localparam int TargetFrontend = 2;
  localparam int TargetEngine = 3;
  localparam int TargetCodeMem = TargetEngine + NumEngines;
  localparam int TargetRing = TargetCodeMem + NumEngines;
  localparam int TargetLoop = TargetRing + 1;
  localparam int TargetCoef = TargetLoop + 1;
  localparam int TargetAcq = TargetCoef + 1;
  localparam int NumTargets = TargetAcq + 1;

  typedef enum logic [1:0] {
    StateIdle,
    StateBus,
    StateResp
  } state_e;

  state_e                    state_q;

  // AXI channel holding registers
  logic                      awready_q;
  logic                      wready_q;
  logic                      arready_q;
  logic                      aw_held_q;
  logic                      w_held_q;
  logic                      ar_held_q;
  logic     [ AddrWidth-1:0] aw_addr_q;
  logic     [ AddrWidth-1:0] ar_addr_q;
  logic     [ DataWidth-1:0] w_data_q;
  logic                      w_full_q;
  logic                      aw_take;
  logic                      w_take;
  logic                      ar_take;

  // Access in progress
  logic                      prefer_read_q;
  logic                      op_write_q;
  logic     [ AddrWidth-1:0] op_addr_q;
  logic     [ DataWidth-1:0] op_wdata_q;
  logic     [NumTargets-1:0] target_q;

  // Response registers
  logic                      bvalid_q;
  logic                      rvalid_q;
  logic     [           1:0] resp_q;
  logic     [ DataWidth-1:0] rdata_q;

  logic                      write_waiting;
  logic                      read_waiting;
  logic                      start_write;
  logic                      start_read;
  logic                      start;
  logic     [ AddrWidth-1:0] start_addr;
  logic     [NumTargets-1:0] start_target;
  logic                      start_error;
  logic                      bus_done;
  logic                      resp_done;
  logic                      bus_error;
  logic     [ DataWidth-1:0] bus_rdata;

  reg_req_t [NumTargets-1:0] target_req;
  reg_rsp_t [NumTargets-1:0] target_rsp;
  logic     [NumTargets-1:0] target_ready;

  // Accept each AXI channel into its own holding register
  assign aw_take = s_axil_req_i.awvalid & awready_q;
  assign w_take = s_axil_req_i.wvalid & wready_q;
  assign ar_take = s_axil_req_i.arvalid & arready_q;

  // Pick the next access
  // Reads and writes alternate when both are waiting, so neither can starve the other.
  assign write_waiting = aw_held_q & w_held_q;
  assign read_waiting = ar_held_q;
  assign start_write = (state_q == StateIdle) & write_waiting & (~read_waiting | ~prefer_read_q);
  assign start_read = (state_q == StateIdle) & read_waiting & (~write_waiting | prefer_read_q);
  assign start = start_write | start_read;
  assign start_addr = start_write ? aw_addr_q : ar_addr_q;

  // Hold the AXI channels
  // The ready flops are separate from the held flags because every ready must be low in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
      aw_addr_q <= '0;
      ar_addr_q <= '0;
      w_data_q  <= '0;
      w_full_q  <= 1'b0;
    end else begin
      awready_q <= ~(aw_take | (aw_held_q & ~start_write));
      wready_q  <= ~(w_take | (w_held_q & ~start_write));
      arready_q <= ~(ar_take | (ar_held_q & ~start_read));
      aw_held_q <= aw_take | (aw_held_q & ~start_write);
      w_held_q  <= w_take | (w_held_q & ~start_write);
      ar_held_q <= ar_take | (ar_held_q & ~start_read);
      if (aw_take) begin
        aw_addr_q <= s_axil_req_i.awaddr;
      end
      if (w_take) begin
        w_data_q <= s_axil_req_i.wdata;
        w_full_q <= s_axil_req_i.wstrb == {StrbWidth{1'b1}};
      end
      if (ar_take) begin
        ar_addr_q <= s_axil_req_i.araddr;
      end
    end
  end

  // Decode the block
  always_comb begin
    logic [ChanEngineWidth-1:0] chan_engine;
    logic [ChanEngineWidth-1:0] coef_engine;
    logic [ChanEngineWidth-1:0] loop_engine;
    logic [CodeEngineWidth-1:0] code_engine;
    logic                       coef_hit;
    logic                       loop_hit;
    logic [ SlotFieldWidth-1:0] chan_slot;
    logic [ SlotFieldWidth-1:0] code_slot;

    chan_engine  = start_addr[AddrWidth-1:ChanEngineLsb] - ChanFirst;
    coef_engine  = start_addr[AddrWidth-1:ChanEngineLsb] - CoefFirst;
    loop_engine  = start_addr[AddrWidth-1:ChanEngineLsb] - LoopFirst;
    code_engine  = start_addr[AddrWidth-1:CodeEngineLsb] - CodeFirst;
    chan_slot    = start_addr[ChanSlotLsb+:SlotFieldWidth];
    code_slot    = start_addr[CodeSlotLsb+:SlotFieldWidth];

    start_target = '0;
    start_target[TargetGlobal] = start_addr[AddrWidth-1-:PageWidth] == PageGlobal;
    start_target[TargetTimebase] = start_addr[AddrWidth-1-:PageWidth] == PageTimebase;
    start_target[TargetFrontend] = start_addr[AddrWidth-1-:PageWidth] == PageFrontend;
    start_target[TargetRing] = start_addr[AddrWidth-1-:PageWidth] == PageRing;
    start_target[TargetAcq] = start_addr[AddrWidth-1-:PageWidth] == PageAcq;
    coef_hit = 1'b0;
    loop_hit = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      coef_hit |= (coef_engine == ChanEngineWidth'(e)) && (chan_slot < SlotLimit);
      loop_hit |= (loop_engine == ChanEngineWidth'(e)) && (chan_slot < SlotLimit);
    end
    start_target[TargetCoef] = coef_hit;
    start_target[TargetLoop] = loop_hit || (start_addr[AddrWidth-1-:PageWidth] == PageLoop);
    for (int e = 0; e < NumEngines; e++) begin
      start_target[TargetEngine+e] = (chan_engine == ChanEngineWidth'(e))
          && (chan_slot < SlotLimit);
      start_target[TargetCodeMem+e] = (code_engine == CodeEngineWidth'(e))
          && (code_slot < SlotLimit);
    end
  end

  // Refuse unmapped, unaligned and partial accesses here
  assign start_error = (start_target == '0) || (start_addr[1:0] != 2'b00)
      || (start_write && !w_full_q);

  // Run one access at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StateIdle;
      prefer_read_q <= 1'b0;
      op_write_q    <= 1'b0;
      op_addr_q     <= '0;
      op_wdata_q    <= '0;
      target_q      <= '0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (start) begin
            prefer_read_q <= start_write;
            op_write_q    <= start_write;
            op_addr_q     <= start_addr;
            op_wdata_q    <= start_write ? w_data_q : '0;
            target_q      <= start_error ? '0 : start_target;
            state_q       <= start_error ? StateResp : StateBus;
          end
        end
        StateBus: begin
          if (bus_done) begin
            target_q <= '0;
            state_q  <= StateResp;
          end
        end
        StateResp: begin
          if (resp_done) begin
            state_q <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // Drive the register bus
  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      target_req[t]       = '0;
      target_req[t].valid = target_q[t];
      target_req[t].write = op_write_q;
      target_req[t].addr  = op_addr_q;
      target_req[t].wdata = op_wdata_q;
    end
  end

  assign tb_req_o = target_req[TargetTimebase];
  assign fe_req_o = target_req[TargetFrontend];
  assign ring_req_o = target_req[TargetRing];
  assign loop_req_o = target_req[TargetLoop];
  assign coef_req_o = target_req[TargetCoef];
  assign acq_req_o = target_req[TargetAcq];
  assign target_rsp[TargetTimebase] = tb_rsp_i;
  assign target_rsp[TargetFrontend] = fe_rsp_i;
  assign target_rsp[TargetRing] = ring_rsp_i;
  assign target_rsp[TargetLoop] = loop_rsp_i;
  assign target_rsp[TargetCoef] = coef_rsp_i;
  assign target_rsp[TargetAcq] = acq_rsp_i;

  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine_bus
    assign eng_req_o[e] = target_req[TargetEngine+e];
    assign cm_req_o[e] = target_req[TargetCodeMem+e];
    assign target_rsp[TargetEngine+e] = eng_rsp_i[e];
    assign target_rsp[TargetCodeMem+e] = cm_rsp_i[e];
  end

  cg_host_global #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_global (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req_i(target_req[TargetGlobal]),
      .reg_rsp_o(target_rsp[TargetGlobal]),
      .irq_evt_i(irq_evt_i),
      .irq_o    (irq_o)
  );

  // Collect the answer of the selected target
  always_comb begin
    bus_error = 1'b0;
    bus_rdata = '0;
    for (int t = 0; t < NumTargets; t++) begin
      target_ready[t] = target_q[t] & target_rsp[t].ready;
      bus_error |= target_ready[t] & target_rsp[t].error;
      bus_rdata |= {DataWidth{target_ready[t]}} & target_rsp[t].rdata;
    end
  end

  assign bus_done  = |target_ready;
  assign resp_done = (bvalid_q & s_axil_req_i.bready) | (rvalid_q & s_axil_req_i.rready);

  // Hold the AXI response
  // A read that answers SLVERR returns 0 whatever the unit drove.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
      resp_q   <= cg_pkg::AxiRespOkay;
      rdata_q  <= '0;
    end else begin
      if (resp_done) begin
        bvalid_q <= 1'b0;
        rvalid_q <= 1'b0;
      end

      if (state_q == StateIdle && start && start_error) begin
        bvalid_q <= start_write;
        rvalid_q <= start_read;
        resp_q   <= cg_pkg::AxiRespSlvErr;
        rdata_q  <= '0;
      end else if (state_q == StateBus && bus_done) begin
        bvalid_q <= op_write_q;
        rvalid_q <= ~op_write_q;
        resp_q   <= bus_error ? cg_pkg::AxiRespSlvErr : cg_pkg::AxiRespOkay;
        rdata_q  <= (bus_error || op_write_q) ? '0 : bus_rdata;
      end
    end
  end

  always_comb begin
    s_axil_rsp_o         = '0;
    s_axil_rsp_o.awready = awready_q;
    s_axil_rsp_o.wready  = wready_q;
    s_axil_rsp_o.bresp   = resp_q;
    s_axil_rsp_o.bvalid  = bvalid_q;
    s_axil_rsp_o.arready = arready_q;
    s_axil_rsp_o.rdata   = rdata_q;
    s_axil_rsp_o.rresp   = resp_q;
    s_axil_rsp_o.rvalid  = rvalid_q;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Accept nothing in reset
  assert property (@(posedge clk) !rst_n |->
                   !awready_q && !wready_q && !arready_q && !bvalid_q && !rvalid_q)
  else $error("AXI4-Lite slave active in reset");

  // Master keeps valid and payload until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_req_i.awvalid && !awready_q |=>
                   s_axil_req_i.awvalid && $stable(
      s_axil_req_i.awaddr
  ))
  else $error("AW changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_req_i.wvalid && !wready_q |=>
                   s_axil_req_i.wvalid && $stable(
      s_axil_req_i.wdata
  ) && $stable(
      s_axil_req_i.wstrb
  ))
  else $error("W changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_req_i.arvalid && !arready_q |=>
                   s_axil_req_i.arvalid && $stable(
      s_axil_req_i.araddr
  ))
  else $error("AR changed before arready");

  // Slave keeps its response until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   bvalid_q && !s_axil_req_i.bready |=> bvalid_q && $stable(
      resp_q
  ))
  else $error("B changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   rvalid_q && !s_axil_req_i.rready |=> rvalid_q && $stable(
      resp_q
  ) && $stable(
      rdata_q
  ))
  else $error("R changed before rready");

  // Answer one access at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(bvalid_q && rvalid_q))
  else $error("B and R valid together");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (bvalid_q || rvalid_q) == (state_q == StateResp))
  else $error("response valid outside the response state");

  // Keep one register request outstanding
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(target_q))
  else $error("more than one register request");

  assert property (@(posedge clk) disable iff (!rst_n) (target_q != '0) == (state_q == StateBus))
  else $error("register request outside the bus state");

  // Hold the request until ready, then drop it
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StateBus && !bus_done |=>
                   state_q == StateBus && $stable(
      target_q
  ) && $stable(
      op_addr_q
  ) && $stable(
      op_wdata_q
  ) && $stable(
      op_write_q
  ))
  else $error("register request changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) bus_done |=> target_q == '0)
  else $error("register request held after ready");

  // Answer only a request that is outstanding
  for (genvar t = 0; t < NumTargets; t++) begin : gen_rsp_check
    assert property (@(posedge clk) disable iff (!rst_n) target_rsp[t].ready |-> target_q[t])
    else $error("register response without a request on target %0d", t);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
