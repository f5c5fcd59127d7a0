// Code memory of one correlator engine

module cg_code_mem #(
    parameter type reg_req_t    = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t    = cg_pkg::cg_reg_rsp_t,
    parameter type refill_req_t = cg_pkg::cg_refill_req_t,
    parameter type refill_rsp_t = cg_pkg::cg_refill_rsp_t,
    parameter type acq_req_t    = cg_pkg::cg_acq_rd_req_t,
    parameter type acq_rsp_t    = cg_pkg::cg_acq_rd_rsp_t,
    // Kept for benches that name the engine. The host interface decodes the engine field.
    // verilator lint_off UNUSEDPARAM
    parameter int  EngineIndex  = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic        clk,
    input  logic        rst_n,
    input  refill_req_t refill_req_i,
    output refill_rsp_t refill_rsp_o,
    input  acq_req_t    acq_req_i,
    output acq_rsp_t    acq_rsp_o,
    // The engine field of the address is decoded by the host interface.
    // verilator lint_off UNUSEDSIGNAL
    input  reg_req_t    reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t    reg_rsp_o
);

  localparam int NumSlots = cg_pkg::NumSlots;
  localparam int SlotWidth = cg_pkg::SlotWidth;
  localparam int CodeWordWidth = cg_pkg::CodeWordWidth;
  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int NumMacros = cg_pkg::CG_CFG.code_macros;
  localparam int MacroDepth = cg_pkg::CG_CFG.macro_depth;
  localparam int CodeWords = cg_pkg::CG_CFG.code_words;
  localparam int OverlayWords = cg_pkg::CG_CFG.overlay_words;
  localparam int RowWidth = $clog2(MacroDepth);
  localparam int MacroWidth = $clog2(NumMacros);
  localparam int TagWidth = 4;

  // Macro layout
  // Pilot and overlay share macros 0 and 1, data sits in macros 2 and 3, and each pair splits
  // the slots into halves, so a pilot and a data refill of one slot never meet on a macro.
  localparam int SlotsPerMacro = NumSlots / 2;
  localparam int OverlayBase = SlotsPerMacro * CodeWords;
  localparam int MacroUsed = OverlayBase + SlotsPerMacro * OverlayWords;
  localparam int LocalWidth = $clog2(SlotsPerMacro);

  // Host address fields
  localparam int OffsetWidth = 12;
  localparam int SlotLsb = 12;
  localparam int SlotFieldWidth = 4;
  localparam int WordLsb = 2;
  localparam int CodeFieldWidth = 9;
  localparam int OverlayFieldWidth = 6;
  localparam logic [3:0] OverlayPage = 4'hE;

  if (NumSlots != 10 || NumMacros != 4 || MacroUsed > MacroDepth) begin : gen_layout_check
    $error("cg_code_mem: layout is built for ten slots in four macros");
  end

  typedef enum logic [1:0] {
    HostIdle,
    HostWait,
    HostRead,
    HostResp
  } host_state_e;

  // Place of a word in the macros
  typedef struct packed {
    logic                  illegal;
    logic [MacroWidth-1:0] macro;
    logic [RowWidth-1:0]   row;
  } place_t;

  // Refill in flight
  typedef struct packed {
    logic                  valid;
    logic                  illegal;
    logic [MacroWidth-1:0] macro;
    logic [SlotWidth-1:0]  slot;
    logic [TagWidth-1:0]   tag;
  } refill_stage_t;

  logic                                          port_rst_n;
  logic                                          port_up_q;
  logic                                          port_reset_seen_q;
  logic                                          alive_q;

  // Refill pipeline
  refill_stage_t                                 refill_access_q;
  refill_stage_t                                 refill_return_q;
  logic          [  RowWidth-1:0]                refill_row_q;
  place_t                                        refill_decode;
  logic                                          refill_take;
  refill_rsp_t                                   refill_rsp_q;

  // Acquisition port
  logic                                          acq_pending_q;
  place_t                                        acq_place_q;
  place_t                                        acq_decode;
  logic                                          acq_grant;
  logic                                          acq_take;
  logic                                          acq_ready;
  logic                                          acq_return_q;
  logic                                          acq_return_illegal_q;
  logic          [MacroWidth-1:0]                acq_return_macro_q;
  logic                                          acq_valid_q;
  logic          [ DataWidth-1:0]                acq_data_q;

  // Host port
  host_state_e                                   host_state_q;
  logic                                          host_write_q;
  logic                                          host_error_q;
  logic          [MacroWidth-1:0]                host_macro_q;
  logic          [  RowWidth-1:0]                host_row_q;
  logic          [ DataWidth-1:0]                host_wdata_q;
  logic          [ DataWidth-1:0]                host_rdata_q;
  place_t                                        host_decode;
  logic                                          host_grant;

  // Macro ports
  logic          [ NumMacros-1:0]                macro_req;
  logic          [ NumMacros-1:0]                macro_we;
  logic          [ NumMacros-1:0]                use_refill;
  logic          [ NumMacros-1:0]                use_acq;
  logic          [ NumMacros-1:0]                use_host;
  logic          [ NumMacros-1:0][ RowWidth-1:0] macro_addr;
  logic          [ NumMacros-1:0][DataWidth-1:0] macro_rdata;

  // Reset the macro side on a clock edge
  // The contents survive a core reset, so the state that drives the macro pins takes a copy of
  // the reset that asserts and releases on clock edges. An asynchronous reset would move ce, we,
  // addr and wd inside the setup window of a write that is under way.
  cg_sync_2ff u_port_reset (
      .clk  (clk),
      .rst_n(1'b1),
      .d_i  (rst_n),
      .q_o  (port_rst_n)
  );

  // Accept and answer only after the macro side has been reset
  // The copy can fall one cycle after rst_n has risen again, so the handshakes wait until the
  // macro side has been seen in reset and out of it. They drop at once with rst_n.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      port_up_q <= 1'b0;
    end else begin
      port_up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reset_seen_q <= 1'b0;
      alive_q           <= 1'b0;
    end else begin
      port_reset_seen_q <= port_reset_seen_q | ~port_up_q;
      alive_q           <= port_reset_seen_q & port_up_q;
    end
  end

  // Place a word of one slot in the layout
  function automatic place_t place(input logic [SlotWidth-1:0] slot, input logic [1:0] region,
                                   input logic [CodeWordWidth-1:0] word);
    place_t                  placement;
    logic                    upper;
    logic   [LocalWidth-1:0] local_slot;
    logic   [  RowWidth-1:0] code_base;

    upper = slot >= SlotWidth'(SlotsPerMacro);
    local_slot = upper ? LocalWidth'(slot - SlotWidth'(SlotsPerMacro)) : LocalWidth'(slot);
    code_base = RowWidth'(local_slot) * RowWidth'(CodeWords);

    placement = '0;
    unique case (region)
      cg_pkg::REGION_PILOT: begin
        placement.macro = {1'b0, upper};
        placement.row = code_base + RowWidth'(word);
        placement.illegal = word >= CodeWordWidth'(CodeWords);
      end
      cg_pkg::REGION_DATA: begin
        placement.macro = {1'b1, upper};
        placement.row = code_base + RowWidth'(word);
        placement.illegal = word >= CodeWordWidth'(CodeWords);
      end
      cg_pkg::REGION_OVERLAY: begin
        placement.macro = {1'b0, upper};
        placement.row = RowWidth'(OverlayBase) + RowWidth'(local_slot) * RowWidth'(OverlayWords)
            + RowWidth'(word[OverlayFieldWidth-1:0]);
        placement.illegal = word >= CodeWordWidth'(OverlayWords);
      end
      default: begin
        placement.illegal = 1'b1;
      end
    endcase
    if (slot >= SlotWidth'(NumSlots)) begin
      placement.illegal = 1'b1;
    end
    return placement;
  endfunction

  // Accept refills at full rate
  assign refill_take   = refill_req_i.valid && refill_rsp_o.ready;
  assign refill_decode = place(refill_req_i.slot, refill_req_i.region, refill_req_i.word);

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      refill_access_q <= '0;
      refill_row_q    <= '0;
      refill_return_q <= '0;
    end else begin
      refill_access_q.valid <= refill_take;
      if (refill_take) begin
        refill_access_q.illegal <= refill_decode.illegal;
        refill_access_q.macro   <= refill_decode.macro;
        refill_access_q.slot    <= refill_req_i.slot;
        refill_access_q.tag     <= refill_req_i.tag;
        refill_row_q            <= refill_decode.row;
      end
      refill_return_q <= refill_access_q;
    end
  end

  // Hold one acquisition read
  assign acq_decode = place(acq_req_i.slot, cg_pkg::REGION_PILOT, acq_req_i.word);
  assign acq_grant = acq_pending_q && (acq_place_q.illegal || !(refill_access_q.valid &&
      !refill_access_q.illegal && refill_access_q.macro == acq_place_q.macro));
  assign acq_ready = alive_q && (!acq_pending_q || acq_grant);
  assign acq_take = acq_req_i.valid && acq_ready;

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      acq_pending_q        <= 1'b0;
      acq_place_q          <= '0;
      acq_return_q         <= 1'b0;
      acq_return_illegal_q <= 1'b0;
      acq_return_macro_q   <= '0;
    end else begin
      if (acq_take) begin
        acq_pending_q <= 1'b1;
        acq_place_q   <= acq_decode;
      end else if (acq_grant) begin
        acq_pending_q <= 1'b0;
      end
      acq_return_q <= acq_grant;
      if (acq_grant) begin
        acq_return_illegal_q <= acq_place_q.illegal;
        acq_return_macro_q   <= acq_place_q.macro;
      end
    end
  end

  // Decode the host address
  always_comb begin
    logic [   OffsetWidth-1:0] offset;
    logic [SlotFieldWidth-1:0] slot_field;
    logic [CodeFieldWidth-1:0] word_field;
    logic [               1:0] region;
    logic                      mapped;

    offset     = reg_req_i.addr[OffsetWidth-1:0];
    slot_field = reg_req_i.addr[SlotLsb+:SlotFieldWidth];
    word_field = offset[WordLsb+:CodeFieldWidth];
    if (offset[OffsetWidth-1-:4] == OverlayPage) begin
      region = cg_pkg::REGION_OVERLAY;
      mapped = 1'b1;
      word_field = CodeFieldWidth'(offset[WordLsb+:OverlayFieldWidth]);
    end else begin
      region = offset[OffsetWidth-1] ? cg_pkg::REGION_DATA : cg_pkg::REGION_PILOT;
      mapped = word_field < CodeFieldWidth'(CodeWords);
    end
    host_decode = place(SlotWidth'(slot_field), region, word_field);
    if (!mapped || offset[WordLsb-1:0] != '0 || slot_field >= SlotFieldWidth'(NumSlots)) begin
      host_decode.illegal = 1'b1;
    end
  end

  // Serve the host after refills and acquisition reads
  assign host_grant = (host_state_q == HostWait) && !host_error_q && !use_refill[host_macro_q]
      && !use_acq[host_macro_q];

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      host_state_q <= HostIdle;
      host_write_q <= 1'b0;
      host_error_q <= 1'b0;
      host_macro_q <= '0;
      host_row_q   <= '0;
      host_wdata_q <= '0;
      host_rdata_q <= '0;
    end else begin
      case (host_state_q)
        HostIdle: begin
          if (reg_req_i.valid && alive_q) begin
            host_write_q <= reg_req_i.write;
            host_error_q <= host_decode.illegal;
            host_macro_q <= host_decode.macro;
            host_row_q   <= host_decode.row;
            host_wdata_q <= reg_req_i.wdata;
            host_rdata_q <= '0;
            host_state_q <= host_decode.illegal ? HostResp : HostWait;
          end
        end
        HostWait: begin
          if (host_grant) begin
            host_state_q <= host_write_q ? HostResp : HostRead;
          end
        end
        HostRead: begin
          host_rdata_q <= macro_rdata[host_macro_q];
          host_state_q <= HostResp;
        end
        HostResp: begin
          host_state_q <= HostIdle;
        end
        default: begin
          host_state_q <= HostIdle;
        end
      endcase
    end
  end

  // Drive each macro from its highest-priority requester
  for (genvar m = 0; m < NumMacros; m++) begin : gen_port
    assign use_refill[m] = refill_access_q.valid && !refill_access_q.illegal
        && refill_access_q.macro == MacroWidth'(m);
    assign use_acq[m] = acq_grant && !acq_place_q.illegal && acq_place_q.macro == MacroWidth'(m);
    assign use_host[m] = host_grant && host_macro_q == MacroWidth'(m);
    assign macro_req[m] = use_refill[m] || use_acq[m] || use_host[m];
    assign macro_we[m] = use_host[m] && host_write_q;
    assign macro_addr[m] = use_refill[m] ? refill_row_q : use_acq[m] ? acq_place_q.row : host_row_q;
  end

  for (genvar m = 0; m < NumMacros; m++) begin : gen_macro
    cg_ram_sp #(
        .Depth(MacroDepth),
        .Width(DataWidth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (port_rst_n),
        .req_i  (macro_req[m]),
        .we_i   (macro_we[m]),
        .addr_i (macro_addr[m]),
        .wdata_i(host_wdata_q),
        .rdata_o(macro_rdata[m])
    );
  end

  // Register the read data
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      refill_rsp_q <= '0;
      acq_valid_q  <= 1'b0;
      acq_data_q   <= '0;
    end else begin
      refill_rsp_q.ready <= 1'b1;
      refill_rsp_q.valid <= refill_return_q.valid;
      if (refill_return_q.valid) begin
        refill_rsp_q.slot <= refill_return_q.slot;
        refill_rsp_q.tag  <= refill_return_q.tag;
        refill_rsp_q.data <= refill_return_q.illegal ? '0 : macro_rdata[refill_return_q.macro];
      end
      acq_valid_q <= acq_return_q;
      if (acq_return_q) begin
        acq_data_q <= acq_return_illegal_q ? '0 : macro_rdata[acq_return_macro_q];
      end
    end
  end

  always_comb begin
    refill_rsp_o       = refill_rsp_q;
    refill_rsp_o.ready = alive_q && refill_rsp_q.ready;
    refill_rsp_o.valid = alive_q && refill_rsp_q.valid;
  end

  always_comb begin
    acq_rsp_o       = '0;
    acq_rsp_o.ready = acq_ready;
    acq_rsp_o.valid = alive_q && acq_valid_q;
    acq_rsp_o.data  = acq_data_q;
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = alive_q && host_state_q == HostResp;
    reg_rsp_o.error = host_error_q;
    reg_rsp_o.rdata = host_rdata_q;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Accept nothing in reset
  assert property (@(posedge clk) !rst_n |-> !refill_rsp_o.ready && !acq_rsp_o.ready &&
                   !reg_rsp_o.ready)
  else $error("code memory ready in reset");

  // Refill request is well formed
  assert property (@(posedge clk) disable iff (!rst_n)
                   refill_req_i.valid |-> !refill_decode.illegal)
  else
    $error(
        "refill of slot %0d region %0d word %0d outside the code memory",
        refill_req_i.slot,
        refill_req_i.region,
        refill_req_i.word
    );

  // Refill answered in request order after a fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
                   refill_take |-> ##3 refill_rsp_o.valid && refill_rsp_o.tag == $past(
      refill_req_i.tag, 3
  ) && refill_rsp_o.slot == $past(
      refill_req_i.slot, 3
  ))
  else $error("refill response lost or out of order");

  assert property (@(posedge clk) disable iff (!rst_n) refill_rsp_o.valid |-> $past(refill_take, 3))
  else $error("refill response without a request");

  // Refills are never held back
  assert property (@(posedge clk) disable iff (!rst_n)
                   refill_access_q.valid && !refill_access_q.illegal |->
                   macro_req[refill_access_q.macro] && !macro_we[refill_access_q.macro] &&
                       macro_addr[refill_access_q.macro] == refill_row_q)
  else $error("refill starved at its macro");

  // One requester per macro
  for (genvar m = 0; m < NumMacros; m++) begin : gen_one_user
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {use_refill[m], use_acq[m], use_host[m]}
    ))
    else $error("macro %0d granted twice", m);
  end

  // Acquisition request held until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_req_i.valid && !acq_ready |=> acq_req_i.valid && $stable(
      acq_req_i.slot
  ) && $stable(
      acq_req_i.word
  ))
  else $error("acquisition request changed before ready");

  // Host request held until ready, and answered once
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid && $stable(
      reg_req_i.addr
  ) && $stable(
      reg_req_i.write
  ) && $stable(
      reg_req_i.wdata
  ))
  else $error("register request changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> reg_req_i.valid)
  else $error("register response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |=> !reg_rsp_o.ready)
  else $error("register response longer than one cycle");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
