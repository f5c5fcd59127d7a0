// Record selection and beat assembly

module cg_rec_build #(
    parameter type acq_record_t = cg_acq_pkg::record_t,
    localparam int NumRings = cg_pkg::NumRings,
    localparam int NumEngines = cg_pkg::NumEngines,
    localparam int NumEvents = cg_pkg::NumEvents,
    localparam int PtrWidth = cg_pkg::RingPtrWidth,
    localparam int UnitsWidth = cg_pkg::RecUnitsWidth,
    localparam int SlotWidth = cg_pkg::SlotWidth,
    localparam int DataWidth = cg_pkg::MemDataWidth,
    localparam int SampleWidth = cg_pkg::SampleWidth
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                 [   NumRings-1:0]               enable_i,
    input  logic                 [   NumRings-1:0][PtrWidth-1:0] free_i,
    input  logic                 [   NumRings-1:0][PtrWidth-1:0] next_i,
    input  logic                                                 meas_enable_i,
    input  logic                                                 event_enable_i,
    output logic                                                 reserve_o,
    output logic                                                 reserve_ring_o,
    output logic                 [ UnitsWidth-1:0]               reserve_units_o,
    output logic                                                 drop_o,
    output logic                                                 drop_ring_o,
    output logic                 [  NumEvents-1:0]               mark_lost_o,
    output logic                                                 rec_valid_o,
    input  logic                                                 rec_ready_i,
    output logic                                                 rec_ring_o,
    output logic                 [   PtrWidth-1:0]               rec_start_o,
    output logic                 [ UnitsWidth-1:0]               rec_units_o,
    output logic                                                 beat_valid_o,
    output logic                 [  DataWidth-1:0]               beat_data_o,
    input  logic                                                 beat_ready_i,
    input  logic                                                 meas_full_i,
    input  logic                 [SampleWidth-1:0]               meas_sample_i,
    output logic                                                 meas_release_o,
    input  logic                                                 meas_release_ack_i,
    output logic                                                 meas_busy_o,
    output logic                 [ NumEngines-1:0]               meas_rd_valid_o,
    output logic                 [  SlotWidth-1:0]               meas_rd_slot_o,
    input  cg_pkg::cg_meas_t     [ NumEngines-1:0]               meas_rd_data_i,
    input  logic                 [  NumEvents-1:0]               mark_valid_i,
    input  cg_pkg::cg_mark_t     [  NumEvents-1:0]               mark_i,
    input  logic                                                 dump_empty_i,
    input  cg_pkg::cg_rec_dump_t                                 dump_i,
    output logic                                                 dump_pop_o,
    input  logic                                                 acq_valid_i,
    input  acq_record_t                                          acq_i,
    output logic                                                 acq_taken_o
);

  import cg_pkg::*;

  localparam int BeatIndexWidth = 7;
  localparam int SeqWidth = 16;
  localparam logic [UnitsWidth-1:0] MeasUnits = UnitsWidth'(16);
  localparam logic [UnitsWidth-1:0] DumpUnits = UnitsWidth'(2);
  localparam logic [UnitsWidth-1:0] EventUnits = UnitsWidth'(1);
  localparam logic [UnitsWidth-1:0] AcqUnits = UnitsWidth'(1);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(NumSlots - 1);
  localparam logic [EngineWidth-1:0] LastEngine = EngineWidth'(NumEngines - 1);

  typedef enum logic [2:0] {
    KindMeas  = 3'd1,
    KindDump  = 3'd2,
    KindEvent = 3'd3,
    KindAcq   = 3'd4
  } kind_e;

  typedef enum logic [1:0] {
    LatchNeed,
    LatchWait,
    LatchHave
  } latch_e;

  typedef logic [DataWidth-1:0] beat_t;

  // Record in progress
  logic streaming_q;
  kind_e kind_q;
  logic [BeatIndexWidth-1:0] beat_q;
  logic [BeatIndexWidth-1:0] beat_last_q;
  logic [SeqWidth-1:0] seq_cur_q;
  logic [SeqWidth-1:0] seq_q[NumRings];
  logic last_ring_q;

  // Waiting marks
  logic [NumEvents-1:0] pending_q;
  cg_mark_t [NumEvents-1:0] pending_mark_q;
  cg_mark_t mark_cur_q;
  logic mark_input_q;
  logic [NumEvents-1:0] mark_take;
  logic [NumEvents-1:0] mark_arrive;

  // Acquisition record
  acq_record_t acq_q;

  // Measurement bank
  logic meas_busy_q;
  logic release_q;
  logic [EngineWidth-1:0] engine_q;
  logic [SlotWidth-1:0] slot_q;
  logic [1:0] part_q;
  logic entries_done_q;
  latch_e latch_q;
  cg_meas_t meas_q;

  // Choice of the next record
  logic ring0_ready;
  logic ring1_ready;
  logic choose_ring;
  kind_e choose_kind;
  logic [UnitsWidth-1:0] choose_units;
  logic choose_input;
  logic offer;
  logic fits;
  logic take;
  logic drop;

  // Beat output
  logic entry_beat;
  logic push;
  logic last_beat;
  beat_t beat_data;
  logic beat_full;
  logic beat_empty;

  // Pick the next record
  // Rings alternate when both have a record waiting. In ring 0 marks go first, then the
  // acquisition record, then the epoch.
  assign ring0_ready = |pending_q || acq_valid_i || (meas_enable_i && meas_full_i && !meas_busy_q);
  assign ring1_ready = !dump_empty_i;
  assign choose_ring = ring1_ready && (!ring0_ready || !last_ring_q);

  always_comb begin
    choose_input = 1'b0;
    if (choose_ring) begin
      choose_kind  = KindDump;
      choose_units = DumpUnits;
    end else if (|pending_q) begin
      choose_kind  = KindEvent;
      choose_units = EventUnits;
      choose_input = !pending_q[0];
    end else if (acq_valid_i) begin
      choose_kind  = KindAcq;
      choose_units = AcqUnits;
    end else begin
      choose_kind  = KindMeas;
      choose_units = MeasUnits;
    end
  end

  // Reserve the units or drop the record
  assign offer = !streaming_q && (ring0_ready || ring1_ready);
  assign fits = enable_i[choose_ring] && PtrWidth'(choose_units) <= free_i[choose_ring];
  assign take = offer && fits && rec_ready_i;
  assign drop = offer && !fits;

  assign reserve_o = take;
  assign reserve_ring_o = choose_ring;
  assign reserve_units_o = choose_units;
  assign drop_o = drop;
  assign drop_ring_o = choose_ring;
  assign rec_valid_o = take;
  assign rec_ring_o = choose_ring;
  assign rec_start_o = next_i[choose_ring];
  assign rec_units_o = choose_units;
  assign dump_pop_o      = (drop && choose_kind == KindDump) ||
      (push && last_beat && kind_q == KindDump);
  assign acq_taken_o = (take || drop) && choose_kind == KindAcq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q  <= 1'b0;
      kind_q       <= KindMeas;
      beat_last_q  <= '0;
      seq_cur_q    <= '0;
      seq_q        <= '{default: '0};
      last_ring_q  <= 1'b0;
      mark_cur_q   <= '0;
      mark_input_q <= 1'b0;
    end else begin
      if (take || drop) begin
        seq_q[choose_ring] <= seq_q[choose_ring] + 1'b1;
        last_ring_q        <= choose_ring;
      end
      if (take) begin
        streaming_q  <= 1'b1;
        kind_q       <= choose_kind;
        beat_last_q  <= BeatIndexWidth'({choose_units - 1'b1, 3'b111});
        seq_cur_q    <= seq_q[choose_ring];
        mark_cur_q   <= pending_mark_q[choose_input];
        mark_input_q <= choose_input;
      end
      if (push && last_beat) begin
        streaming_q <= 1'b0;
      end
    end
  end

  // Keep the acquisition record while its beats go out
  // The engine may start its next search as soon as the record is taken.
  always_ff @(posedge clk) begin
    if (take && choose_kind == KindAcq) begin
      acq_q <= acq_i;
    end
  end

  // Hold one waiting mark per input
  // A mark arriving in the cycle its predecessor is taken simply waits, so only a mark that meets
  // a still-waiting one is lost.
  for (genvar k = 0; k < NumEvents; k++) begin : gen_mark
    assign mark_take[k]   = (take || drop) && choose_kind == KindEvent && choose_input == 1'(k);
    assign mark_arrive[k] = mark_valid_i[k] && event_enable_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      pending_mark_q <= '0;
    end else begin
      for (int k = 0; k < NumEvents; k++) begin
        if (mark_arrive[k] && (!pending_q[k] || mark_take[k])) begin
          pending_q[k]      <= 1'b1;
          pending_mark_q[k] <= mark_i[k];
        end else if (mark_take[k]) begin
          pending_q[k] <= 1'b0;
        end
      end
    end
  end

  assign mark_lost_o = mark_arrive & pending_q & ~mark_take;

  // Walk the beats of the record
  assign entry_beat  = kind_q == KindMeas && beat_q >= BeatIndexWidth'(2) && !entries_done_q;
  assign push        = streaming_q && !beat_full && (!entry_beat || latch_q == LatchHave);
  assign last_beat   = beat_q == beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (take) begin
      beat_q <= '0;
    end else if (push) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Read the latches of the bank one channel at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q       <= '0;
      slot_q         <= '0;
      part_q         <= '0;
      entries_done_q <= 1'b0;
      latch_q        <= LatchNeed;
    end else if (take) begin
      engine_q       <= '0;
      slot_q         <= '0;
      part_q         <= '0;
      entries_done_q <= 1'b0;
      latch_q        <= LatchNeed;
    end else if (streaming_q && entry_beat) begin
      unique case (latch_q)
        LatchNeed: latch_q <= LatchWait;
        LatchWait: latch_q <= LatchHave;
        default: begin
          if (push) begin
            part_q <= part_q + 1'b1;
            if (part_q == 2'd2) begin
              part_q  <= '0;
              latch_q <= LatchNeed;
              slot_q  <= (slot_q == LastSlot) ? '0 : slot_q + 1'b1;
              if (slot_q == LastSlot) begin
                engine_q <= engine_q + 1'b1;
                if (engine_q == LastEngine) begin
                  entries_done_q <= 1'b1;
                end
              end
            end
          end
        end
      endcase
    end
  end

  // The engines answer a read in the next cycle
  always_ff @(posedge clk) begin
    if (streaming_q && entry_beat && latch_q == LatchWait) begin
      meas_q <= meas_rd_data_i[engine_q];
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : gen_read
    assign meas_rd_valid_o[e] = streaming_q && entry_beat && latch_q == LatchNeed &&
        engine_q == EngineWidth'(e);
  end
  assign meas_rd_slot_o = slot_q;

  // Own the bank from the offer until the timebase has freed it
  // The bank is freed once the last latch is read, before the record's responses return.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_busy_q <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      if ((take || drop) && choose_kind == KindMeas) begin
        meas_busy_q <= 1'b1;
      end
      if ((drop && choose_kind == KindMeas) ||
          (streaming_q && entry_beat && latch_q == LatchWait && engine_q == LastEngine &&
           slot_q == LastSlot)) begin
        release_q <= 1'b1;
      end
      if (release_q && meas_release_ack_i) begin
        release_q   <= 1'b0;
        meas_busy_q <= 1'b0;
      end
    end
  end

  assign meas_release_o = release_q;
  assign meas_busy_o    = meas_busy_q;

  // Lay out the beats
  function automatic beat_t header(input logic [7:0] kind, input logic [UnitsWidth-1:0] unit_count,
                                   input logic [SeqWidth-1:0] seq, input logic [31:0] info);
    return {info, seq, 8'(unit_count), kind};
  endfunction

  function automatic beat_t meas_beat(input cg_meas_t meas, input logic [1:0] part);
    unique case (part)
      2'd0: return {meas.period_count, meas.code_frac};
      2'd1: return {meas.carr_cycles, meas.carr_frac};
      default: return {32'b0, meas.active, 1'b0, meas.lock, meas.state, meas.cn0, 2'b0, meas.chip};
    endcase
  endfunction

  function automatic beat_t acq_beat(input acq_record_t acq, input logic [BeatIndexWidth-1:0] index,
                                     input logic [SeqWidth-1:0] seq);
    beat_t beat;
    beat = '0;
    unique case (index)
      7'd0: begin
        beat = header(
            8'(KindAcq),
            AcqUnits,
            seq,
            {
              3'b0, acq.blocks, 4'b0, acq.coherent, 4'b0, acq.period, 2'b0, acq.channel
            }
        );
      end
      7'd1: beat = acq.date;
      7'd2: beat = 64'(acq.result.noise);
      7'd3: begin
        beat = {
          acq.gap,
          acq.result.detected,
          1'b0,
          acq.result.valid,
          4'b0,
          acq.result.exponent,
          acq.cfar,
          acq.doppler
        };
      end
      7'd4, 7'd5, 7'd6: begin
        beat = {
          8'b0,
          8'(acq.result.peak[index-7'd4].bin),
          acq.result.peak[index-7'd4].phase,
          acq.result.peak[index-7'd4].value
        };
      end
      default: beat = '0;
    endcase
    return beat;
  endfunction

  function automatic beat_t dump_beat(input cg_rec_dump_t dump,
                                      input logic [BeatIndexWidth-1:0] index,
                                      input logic [SeqWidth-1:0] seq);
    beat_t beat;
    beat = '0;
    unique case (index)
      7'd0: begin
        beat = header(
            8'(KindDump),
            DumpUnits,
            seq,
            {
              3'b0,
              dump.overlay_bit,
              dump.state,
              dump.ms_in_code,
              dump.cmd_seq,
              dump.restart,
              dump.saturated,
              dump.overlay_wipe,
              dump.dump_ms,
              2'b0,
              dump.channel
            }
        );
      end
      7'd1: beat = dump.sample;
      7'd2: beat = {21'b0, dump.overlay_index, dump.period_count};
      7'd3: beat = {dump.code_freq, dump.carr_freq};
      7'd4: begin
        beat = {
          dump.beta,
          dump.rho,
          8'b0,
          7'b0,
          dump.coef_bank,
          dump.tlp_mode,
          dump.code_ms,
          dump.b6_invert,
          dump.b6_blank,
          dump.pilot_sel
        };
      end
      7'd5, 7'd6, 7'd7, 7'd8, 7'd9, 7'd10, 7'd11, 7'd12, 7'd13: begin
        beat = {32'(dump.acc[index-7'd5].q), 32'(dump.acc[index-7'd5].i)};
      end
      default: beat = '0;
    endcase
    return beat;
  endfunction

  always_comb begin
    beat_data = '0;
    unique case (kind_q)
      KindMeas: begin
        if (beat_q == 7'd0) begin
          beat_data = header(8'(KindMeas), MeasUnits, seq_cur_q, 32'(NumChannels));
        end else if (beat_q == 7'd1) begin
          beat_data = meas_sample_i;
        end else if (!entries_done_q) begin
          beat_data = meas_beat(meas_q, part_q);
        end
      end
      KindDump: beat_data = dump_beat(dump_i, beat_q, seq_cur_q);
      KindAcq:  beat_data = acq_beat(acq_q, beat_q, seq_cur_q);
      default: begin
        if (beat_q == 7'd0) begin
          beat_data = header(
            8'(KindEvent),
            EventUnits,
            seq_cur_q,
            {
              mark_cur_q.count, 3'b0, mark_cur_q.valid, mark_cur_q.cycle, 7'b0, mark_input_q
            }
          );
        end else if (beat_q == 7'd1) begin
          beat_data = mark_cur_q.sample;
        end
      end
    endcase
  end

  // Queue the beats for the W channel
  cg_rec_fifo #(
      .item_t(beat_t),
      .Depth (2)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push),
      .item_i (beat_data),
      .pop_i  (beat_ready_i),
      .item_o (beat_data_o),
      .empty_o(beat_empty),
      .full_o (beat_full)
  );

  assign beat_valid_o = !beat_empty;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Offer a record only when the writer is between records
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !streaming_q && rec_ready_i)
  else $error("record reserved while another was being assembled");

  // Read latches only from a readable bank that the writer owns
  assert property (@(posedge clk) disable iff (!rst_n) |meas_rd_valid_o |-> meas_full_i &&
                   meas_busy_q)
  else $error("latch read without an owned, readable bank");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(meas_rd_valid_o))
  else $error("latch read from two engines at once");

  // Free the bank once, and only after every latch was read
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> meas_busy_q)
  else $error("bank release without ownership");

  assert property (@(posedge clk) disable iff (!rst_n)
                   streaming_q && kind_q == KindMeas && push && last_beat |-> entries_done_q)
  else $error("measurement record ended before its last channel");

  // Keep the beat count of the record
  assert property (@(posedge clk) disable iff (!rst_n) streaming_q |-> beat_q <= beat_last_q)
  else $error("record ran past its length");

  // Take the acquisition record only while it is offered
  assert property (@(posedge clk) disable iff (!rst_n) acq_taken_o |-> acq_valid_i)
  else $error("acquisition record taken without an offer");

  // Never hand over a dump record from an empty buffer
  assert property (@(posedge clk) disable iff (!rst_n)
                   streaming_q && kind_q == KindDump |-> !dump_empty_i)
  else $error("dump record without a buffer entry");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
