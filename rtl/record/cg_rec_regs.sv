// Record ring registers and pointers

module cg_rec_regs #(
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    localparam int NumRings = cg_pkg::NumRings,
    localparam int PtrWidth = cg_pkg::RingPtrWidth,
    localparam int UnitAddrWidth = cg_pkg::UnitAddrWidth,
    localparam int UnitsWidth = cg_pkg::RecUnitsWidth,
    localparam int NumChannels = cg_pkg::NumChannels
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  reg_req_t                                      reg_req_i,
    output reg_rsp_t                                      reg_rsp_o,
    input  logic                                          reserve_i,
    input  logic                                          reserve_ring_i,
    input  logic     [ UnitsWidth-1:0]                    reserve_units_i,
    input  logic                                          drop_i,
    input  logic                                          drop_ring_i,
    input  logic                                          dump_lost_i,
    input  logic                                          mark_lost_i,
    input  logic                                          meas_busy_i,
    input  logic                                          done_i,
    input  logic                                          done_ring_i,
    input  logic     [ UnitsWidth-1:0]                    done_units_i,
    input  logic                                          done_ok_i,
    input  logic                                          error_i,
    input  logic                                          error_ring_i,
    output logic     [   NumRings-1:0]                    enable_o,
    output logic     [   NumRings-1:0][     PtrWidth-1:0] next_o,
    output logic     [   NumRings-1:0][     PtrWidth-1:0] free_o,
    output logic     [   NumRings-1:0][     PtrWidth-1:0] last_o,
    output logic     [   NumRings-1:0][UnitAddrWidth-1:0] base_o,
    output logic                                          meas_enable_o,
    output logic                                          event_enable_o,
    output logic     [NumChannels-1:0]                    dump_enable_o,
    output logic     [   NumRings-1:0]                    written_evt_o,
    output logic     [   NumRings-1:0]                    threshold_evt_o,
    output logic                                          error_evt_o,
    output logic                                          drop_evt_o
);

  localparam int DataWidth = cg_pkg::HostDataWidth;
  localparam int OffsetWidth = 8;
  localparam int CountWidth = 4;
  localparam int SourceWidth = 16;
  localparam int HighChannels = NumChannels - DataWidth;
  localparam int BaseLowWidth = DataWidth - 6;
  localparam int BaseHighWidth = UnitAddrWidth - BaseLowWidth;
  localparam int CheckDelay = 3;

  // Register offsets within a ring and in the common part
  localparam logic [5:0] RegBaseLo = 6'h00;
  localparam logic [5:0] RegBaseHi = 6'h04;
  localparam logic [5:0] RegSize = 6'h08;
  localparam logic [5:0] RegWrite = 6'h0C;
  localparam logic [5:0] RegRead = 6'h10;
  localparam logic [5:0] RegThreshold = 6'h14;
  localparam logic [5:0] RegCtrl = 6'h18;
  localparam logic [5:0] RegStatus = 6'h1C;
  localparam logic [5:0] RegDrops = 6'h20;
  localparam logic [OffsetWidth-1:0] RegRecCtrl = 8'h80;
  localparam logic [OffsetWidth-1:0] RegDumpRecLo = 8'h84;
  localparam logic [OffsetWidth-1:0] RegDumpRecHi = 8'h88;
  localparam logic [OffsetWidth-1:0] RegSourceDrops = 8'h8C;
  localparam logic [OffsetWidth-1:0] RegRecStatus = 8'h90;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [DataWidth-1:0] word_t;

  // Ring state
  logic [NumRings-1:0][UnitAddrWidth-1:0] base_q;
  ptr_t [NumRings-1:0] size_q;
  ptr_t [NumRings-1:0] last_q;
  ptr_t [NumRings-1:0] write_q;
  ptr_t [NumRings-1:0] read_q;
  ptr_t [NumRings-1:0] next_q;
  ptr_t [NumRings-1:0] threshold_q;
  logic [NumRings-1:0] enable_q;
  logic [NumRings-1:0] error_q;
  logic [NumRings-1:0][CountWidth-1:0] flight_q;
  word_t [NumRings-1:0] drops_q;

  // Free space and fill pipelines
  logic [NumRings-1:0][PtrWidth:0] used_diff_q;
  ptr_t [NumRings-1:0] used_q;
  ptr_t [NumRings-1:0] free_q;
  logic [NumRings-1:0][PtrWidth:0] fill_diff_q;
  ptr_t [NumRings-1:0] fill_q;
  logic [NumRings-1:0][CheckDelay-1:0] check_q;

  // Common state
  logic meas_enable_q;
  logic event_enable_q;
  logic [NumChannels-1:0] dump_enable_q;
  logic [SourceWidth-1:0] dump_lost_q;
  logic [SourceWidth-1:0] mark_lost_q;
  logic [NumRings-1:0] written_q;
  logic [NumRings-1:0] threshold_q_evt;
  logic error_evt_q;
  logic drop_evt_q;

  // Register access
  logic ready_q;
  logic error_rsp_q;
  word_t rdata_q;
  logic request;
  logic write;
  word_t wdata;
  logic [OffsetWidth-1:0] offset;
  logic common;
  logic ring;
  logic [5:0] ring_offset;
  logic known;
  logic refused;
  word_t read_data;
  logic ring_write;
  logic common_write;
  logic ring_idle;
  ptr_t wdata_ptr;
  logic wdata_ptr_fits;
  logic size_ok;
  logic read_ok;
  logic [NumRings-1:0] commit;
  logic [NumRings-1:0] selected;

  // Add units to a pointer and wrap at the ring end
  function automatic ptr_t advance(input ptr_t pointer, input logic [UnitsWidth-1:0] unit_count,
                                   input ptr_t size);
    logic [PtrWidth:0] sum;
    logic [PtrWidth:0] wrapped;
    sum     = {1'b0, pointer} + (PtrWidth + 1)'(unit_count);
    wrapped = sum - {1'b0, size};
    return wrapped[PtrWidth] ? sum[PtrWidth-1:0] : wrapped[PtrWidth-1:0];
  endfunction

  // Decode the request
  assign request        = reg_req_i.valid & ~ready_q;
  assign write          = reg_req_i.write;
  assign wdata          = reg_req_i.wdata;
  assign offset         = reg_req_i.addr[OffsetWidth-1:0];
  assign common         = offset[7];
  assign ring           = offset[6];
  assign ring_offset    = offset[5:0];
  assign ring_idle      = !enable_q[ring] && flight_q[ring] == '0;
  assign wdata_ptr      = wdata[PtrWidth-1:0];
  assign wdata_ptr_fits = wdata[DataWidth-1:PtrWidth] == '0;
  assign size_ok        = wdata_ptr_fits && wdata_ptr >= ptr_t'(2);
  assign read_ok        = wdata_ptr_fits && wdata_ptr < size_q[ring];

  always_comb begin
    known     = 1'b1;
    refused   = 1'b0;
    read_data = '0;
    if (common) begin
      unique case (offset)
        RegRecCtrl:     read_data = DataWidth'({event_enable_q, meas_enable_q});
        RegDumpRecLo:   read_data = dump_enable_q[DataWidth-1:0];
        RegDumpRecHi:   read_data = DataWidth'(dump_enable_q[NumChannels-1:DataWidth]);
        RegSourceDrops: read_data = {mark_lost_q, dump_lost_q};
        RegRecStatus:   read_data = DataWidth'(meas_busy_i);
        default:        known = 1'b0;
      endcase
    end else begin
      unique case (ring_offset)
        RegBaseLo: begin
          read_data = {base_q[ring][BaseLowWidth-1:0], 6'b0};
          refused   = write && !ring_idle;
        end
        RegBaseHi: begin
          read_data = DataWidth'(base_q[ring][UnitAddrWidth-1:BaseLowWidth]);
          refused   = write && !ring_idle;
        end
        RegSize: begin
          read_data = DataWidth'(size_q[ring]);
          refused   = write && (!ring_idle || !size_ok);
        end
        RegWrite: read_data = DataWidth'(write_q[ring]);
        RegRead: begin
          read_data = DataWidth'(read_q[ring]);
          refused   = write && !read_ok;
        end
        RegThreshold: read_data = DataWidth'(threshold_q[ring]);
        RegCtrl: begin
          read_data = DataWidth'(enable_q[ring]);
          refused = write && wdata[0] && !enable_q[ring] &&
              (flight_q[ring] != '0 || size_q[ring] == '0);
        end
        RegStatus: read_data = DataWidth'({flight_q[ring] != '0, error_q[ring]});
        RegDrops: read_data = drops_q[ring];
        default: known = 1'b0;
      endcase
    end
  end

  assign ring_write   = request && write && known && !refused && !common;
  assign common_write = request && write && known && common;

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      error_rsp_q <= 1'b0;
      rdata_q     <= '0;
    end else begin
      ready_q <= request;
      if (request) begin
        error_rsp_q <= !known || refused;
        rdata_q     <= (write || !known) ? '0 : read_data;
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_rsp_q;
    reg_rsp_o.rdata = rdata_q;
  end

  // Commit a record whose responses were all OKAY
  for (genvar r = 0; r < NumRings; r++) begin : gen_commit
    assign selected[r] = ring_write && ring == 1'(r);
    assign commit[r]   = done_i && done_ring_i == 1'(r) && done_ok_i && !error_q[r];
  end

  // Update the rings
  // An error response wins over a CTRL write in the same cycle, so the ring always ends stopped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q      <= '0;
      size_q      <= '0;
      last_q      <= '0;
      write_q     <= '0;
      read_q      <= '0;
      next_q      <= '0;
      threshold_q <= '0;
      enable_q    <= '0;
      error_q     <= '0;
      flight_q    <= '0;
      drops_q     <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        // Host writes
        if (selected[r]) begin
          unique case (ring_offset)
            RegBaseLo: begin
              base_q[r][BaseLowWidth-1:0] <= wdata[DataWidth-1:6];
              write_q[r]                  <= '0;
              read_q[r]                   <= '0;
              next_q[r]                   <= '0;
            end
            RegBaseHi: begin
              base_q[r][UnitAddrWidth-1:BaseLowWidth] <= wdata[BaseHighWidth-1:0];
              write_q[r]                              <= '0;
              read_q[r]                               <= '0;
              next_q[r]                               <= '0;
            end
            RegSize: begin
              size_q[r]  <= wdata_ptr;
              last_q[r]  <= wdata_ptr - ptr_t'(1);
              write_q[r] <= '0;
              read_q[r]  <= '0;
              next_q[r]  <= '0;
            end
            RegRead:      read_q[r] <= wdata_ptr;
            RegThreshold: threshold_q[r] <= wdata_ptr;
            RegCtrl: begin
              if (wdata[0] && !enable_q[r]) begin
                enable_q[r] <= 1'b1;
                error_q[r]  <= 1'b0;
                next_q[r]   <= write_q[r];
              end else if (!wdata[0]) begin
                enable_q[r] <= 1'b0;
              end
            end
            default:      ;
          endcase
        end

        // Reserve units for a record
        if (reserve_i && reserve_ring_i == 1'(r)) begin
          next_q[r] <= advance(next_q[r], reserve_units_i, size_q[r]);
        end

        // Count the records in flight
        flight_q[r] <= flight_q[r] + CountWidth'(reserve_i && reserve_ring_i == 1'(r))
            - CountWidth'(done_i && done_ring_i == 1'(r));

        // Move the write pointer past a written record
        if (commit[r]) begin
          write_q[r] <= advance(write_q[r], done_units_i, size_q[r]);
        end

        // Stop the ring on an error response
        if (error_i && error_ring_i == 1'(r)) begin
          enable_q[r] <= 1'b0;
          error_q[r]  <= 1'b1;
        end

        // Count the dropped records
        if (selected[r] && ring_offset == RegDrops) begin
          drops_q[r] <= word_t'(drop_i && drop_ring_i == 1'(r));
        end else if (drop_i && drop_ring_i == 1'(r) && drops_q[r] != '1) begin
          drops_q[r] <= drops_q[r] + 1'b1;
        end
      end
    end
  end

  // Compute the free space and the fill
  // Each is spread over two stages. Records are at least eight beats apart, so a check never
  // sees a reservation that is still in the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_diff_q <= '0;
      used_q      <= '0;
      free_q      <= '0;
      fill_diff_q <= '0;
      fill_q      <= '0;
      check_q     <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        used_diff_q[r] <= {1'b0, next_q[r]} - {1'b0, read_q[r]};
        used_q[r] <= used_diff_q[r][PtrWidth] ? used_diff_q[r][PtrWidth-1:0] + size_q[r]
                                              : used_diff_q[r][PtrWidth-1:0];
        free_q[r] <= (used_q[r] < last_q[r]) ? last_q[r] - used_q[r] : '0;
        fill_diff_q[r] <= {1'b0, write_q[r]} - {1'b0, read_q[r]};
        fill_q[r] <= fill_diff_q[r][PtrWidth] ? fill_diff_q[r][PtrWidth-1:0] + size_q[r]
                                              : fill_diff_q[r][PtrWidth-1:0];
        check_q[r] <= {check_q[r][CheckDelay-2:0], commit[r]};
      end
    end
  end

  // Update the common registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_enable_q  <= 1'b0;
      event_enable_q <= 1'b0;
      dump_enable_q  <= '0;
      dump_lost_q    <= '0;
      mark_lost_q    <= '0;
    end else begin
      if (common_write && offset == RegRecCtrl) begin
        meas_enable_q  <= wdata[0];
        event_enable_q <= wdata[1];
      end
      if (common_write && offset == RegDumpRecLo) begin
        dump_enable_q[DataWidth-1:0] <= wdata;
      end
      if (common_write && offset == RegDumpRecHi) begin
        dump_enable_q[NumChannels-1:DataWidth] <= wdata[HighChannels-1:0];
      end

      if (common_write && offset == RegSourceDrops) begin
        dump_lost_q <= SourceWidth'(dump_lost_i);
        mark_lost_q <= SourceWidth'(mark_lost_i);
      end else begin
        if (dump_lost_i && dump_lost_q != '1) begin
          dump_lost_q <= dump_lost_q + 1'b1;
        end
        if (mark_lost_i && mark_lost_q != '1) begin
          mark_lost_q <= mark_lost_q + 1'b1;
        end
      end
    end
  end

  // Raise the interrupt events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q       <= '0;
      threshold_q_evt <= '0;
      error_evt_q     <= 1'b0;
      drop_evt_q      <= 1'b0;
    end else begin
      written_q   <= commit;
      error_evt_q <= error_i;
      drop_evt_q  <= drop_i | dump_lost_i | mark_lost_i;
      for (int r = 0; r < NumRings; r++) begin
        threshold_q_evt[r] <= check_q[r][CheckDelay-1] && threshold_q[r] != '0 &&
            fill_q[r] >= threshold_q[r];
      end
    end
  end

  assign enable_o        = enable_q;
  assign next_o          = next_q;
  assign free_o          = free_q;
  assign last_o          = last_q;
  assign base_o          = base_q;
  assign meas_enable_o   = meas_enable_q;
  assign event_enable_o  = event_enable_q;
  assign dump_enable_o   = dump_enable_q;
  assign written_evt_o   = written_q;
  assign threshold_evt_o = threshold_q_evt;
  assign error_evt_o     = error_evt_q;
  assign drop_evt_o      = drop_evt_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_check
    // Keep the pointers inside a sized ring
    assert property (@(posedge clk) disable iff (!rst_n)
                     size_q[r] != '0 |-> write_q[r] < size_q[r] && read_q[r] < size_q[r] &&
                         next_q[r] < size_q[r])
    else $error("ring %0d pointer beyond its size", r);

    // Reserve only what fits, and only on an enabled ring
    assert property (@(posedge clk) disable iff (!rst_n)
                     reserve_i && reserve_ring_i == 1'(r) |->
                         enable_q[r] && ptr_t'(reserve_units_i) <= free_q[r])
    else $error("ring %0d reserved a record that does not fit", r);

    // Complete only records in flight
    assert property (@(posedge clk) disable iff (!rst_n)
                     done_i && done_ring_i == 1'(r) |-> flight_q[r] != '0)
    else $error("ring %0d completed a record it never reserved", r);

    assert property (@(posedge clk) disable iff (!rst_n) flight_q[r] != '1)
    else $error("ring %0d has too many records in flight", r);

    // Change the layout only on an idle ring
    assert property (@(posedge clk) disable iff (!rst_n) flight_q[r] != '0 |=> $stable(
        base_q[r]
    ) && $stable(
        size_q[r]
    ))
    else $error("ring %0d layout changed under a record", r);

    // Let the write pointer trail the reservations
    assert property (@(posedge clk) disable iff (!rst_n)
                     enable_q[r] && flight_q[r] == '0 && !error_q[r] |-> next_q[r] == write_q[r])
    else $error("ring %0d write pointer and reservations disagree while idle", r);
  end

  // Answer every request once
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> !ready_q)
  else $error("ring registers answered twice");

  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> reg_req_i.valid)
  else $error("ring registers answered without a request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
