// Replica code windows and refill

module cg_replica_window #(
    parameter  type refill_req_t      = cg_pkg::cg_refill_req_t,
    parameter  type refill_rsp_t      = cg_pkg::cg_refill_rsp_t,
    localparam int  NumSlots          = cg_pkg::NumSlots,
    localparam int  SlotWidth         = cg_pkg::SlotWidth,
    localparam int  CodeWordWidth     = cg_pkg::CodeWordWidth,
    localparam int  OverlayIndexWidth = cg_pkg::OverlayIndexWidth,
    localparam int  OverlayLenWidth   = cg_pkg::OverlayLenWidth,
    localparam int  MsInCodeWidth     = cg_pkg::MsInCodeWidth,
    localparam int  NumPos            = 3,
    localparam int  WordBits          = 32
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Slot in the first stage
    input  logic                                              stage_valid_i,
    input  logic                                              move_i,
    input  logic                                              load_i,
    // The overlay step flag only qualifies an assertion.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                              overlay_step_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [        SlotWidth-1:0]               slot_i,
    input  logic        [    CodeWordWidth-1:0]               word_i,
    input  logic        [OverlayIndexWidth-1:0]               overlay_index_i,
    input  logic        [    MsInCodeWidth-1:0]               code_ms_i,
    input  logic        [  OverlayLenWidth-1:0]               overlay_len_i,
    // Window of that slot after the move
    output logic        [           NumPos-1:0][WordBits-1:0] pilot_o,
    output logic        [         WordBits-1:0]               data_o,
    output logic        [           NumPos-1:0]               overlay_o,
    output logic        [           NumPos-1:0]               pilot_ready_o,
    output logic                                              data_ready_o,
    output logic        [           NumPos-1:0]               overlay_ready_o,
    output logic                                              resync_o,
    // Code memory
    output refill_req_t                                       refill_req_o,
    input  refill_rsp_t                                       refill_rsp_i
);

  localparam int NumRegions = 3;
  localparam int NumWords = NumRegions * NumPos;
  localparam int SlotSpan = 2 ** SlotWidth;
  localparam int TableDepth = 16;
  localparam int TagWidth = $clog2(TableDepth);
  localparam int CountWidth = TagWidth + 1;
  localparam int WordBitWidth = $clog2(WordBits);
  localparam int RegionWidth = 2;
  localparam int PosPrev = 0;
  localparam int PosCur = 1;
  localparam int PosNext = 2;
  localparam int RegionPilot = 0;
  localparam int RegionData = 1;
  localparam int RegionOverlay = 2;

  typedef enum logic [1:0] {
    WordIdle,
    WordNeed,
    WordWait,
    WordValid
  } word_state_e;

  typedef word_state_e [NumRegions-1:0][NumPos-1:0] window_state_t;

  // Window identity and refill state of one slot
  typedef struct packed {
    logic [NumPos-1:0][CodeWordWidth-1:0]     word;
    logic [NumPos-1:0][OverlayIndexWidth-1:0] bit_index;
    window_state_t                            state;
    logic [MsInCodeWidth-1:0]                 code_ms;
    logic [OverlayLenWidth-1:0]               overlay_len;
    logic                                     resync;
  } ctrl_t;

  // Window contents of one slot
  typedef struct packed {
    logic [NumPos-1:0][WordBits-1:0] pilot;
    logic [NumPos-1:0][WordBits-1:0] data;
    logic [NumPos-1:0]               overlay;
  } contents_t;

  // Refill in flight
  typedef struct packed {
    logic [SlotWidth-1:0]         slot;
    logic [RegionWidth-1:0]       region;
    logic [OverlayIndexWidth-1:0] index;
  } flight_t;

  // Every word of a window is present
  function automatic logic window_complete(input window_state_t state);
    logic complete;
    complete = 1'b1;
    for (int r = 0; r < NumRegions; r++) begin
      for (int p = 0; p < NumPos; p++) begin
        complete &= state[r][p] == WordValid;
      end
    end
    return complete;
  endfunction

  ctrl_t       [         NumSlots-1:0]               ctrl_q;
  ctrl_t       [         NumSlots-1:0]               ctrl_d;
  contents_t   [         NumSlots-1:0]               contents_q;
  contents_t   [         NumSlots-1:0]               contents_d;
  ctrl_t       [         SlotSpan-1:0]               ctrl_span;
  contents_t   [         SlotSpan-1:0]               contents_span;

  // Move of the slot in the first stage
  ctrl_t                                             move_ctrl;
  contents_t                                         move_contents;
  logic        [    CodeWordWidth-1:0]               code_last;
  logic        [    CodeWordWidth-1:0]               word_prev;
  logic        [    CodeWordWidth-1:0]               word_next;
  logic        [OverlayIndexWidth-1:0]               overlay_last;
  logic        [OverlayIndexWidth-1:0]               bit_prev;
  logic        [OverlayIndexWidth-1:0]               bit_next;
  logic                                              code_same;
  logic                                              code_forward;
  logic                                              code_back;
  logic                                              overlay_same;
  logic                                              overlay_forward;
  logic                                              overlay_back;
  logic                                              config_change;
  logic                                              jump;
  logic                                              overlay_jump;
  logic                                              rebuild;

  // Returning refill
  logic                                              rsp_valid_q;
  logic        [        SlotWidth-1:0]               rsp_slot_q;
  logic        [         TagWidth-1:0]               rsp_tag_q;
  logic        [         WordBits-1:0]               rsp_data_q;
  flight_t     [       TableDepth-1:0]               table_q;
  flight_t                                           flight;
  ctrl_t                                             rsp_ctrl;
  contents_t                                         rsp_contents;
  logic                                              rsp_same_slot;

  // Refill issue
  logic        [         NumSlots-1:0][NumWords-1:0] need;
  logic        [         SlotSpan-1:0][NumWords-1:0] need_span;
  logic        [         NumSlots-1:0]               slot_need;
  logic        [         NumSlots-1:0]               slot_after;
  logic        [        SlotWidth-1:0]               last_slot_q;
  logic        [        SlotWidth-1:0]               issue_slot;
  logic        [      RegionWidth-1:0]               issue_region;
  logic        [      RegionWidth-1:0]               issue_pos;
  logic        [OverlayIndexWidth-1:0]               issue_index;
  logic                                              issue;
  logic                                              out_free;
  refill_req_t                                       req_q;
  logic        [         TagWidth-1:0]               wr_ptr_q;
  logic        [         TagWidth-1:0]               rd_ptr_q;
  logic        [       CountWidth-1:0]               count_q;

  // Extend the slot arrays to the full slot field
  assign ctrl_span = ($bits(ctrl_span))'(ctrl_q);
  assign contents_span = ($bits(contents_span))'(contents_q);
  assign need_span = ($bits(need_span))'(need);

  // Find the neighbours of the new prompt word and overlay bit
  assign code_last = CodeWordWidth'({code_ms_i, WordBitWidth'(0)}) - 1'b1;
  assign word_prev = (word_i == '0) ? code_last : word_i - 1'b1;
  assign word_next = (word_i == code_last) ? '0 : word_i + 1'b1;
  assign overlay_last = OverlayIndexWidth'(overlay_len_i - 1'b1);
  assign bit_prev = (overlay_index_i == '0) ? overlay_last : overlay_index_i - 1'b1;
  assign bit_next = (overlay_index_i == overlay_last) ? '0 : overlay_index_i + 1'b1;

  // Shift the window of the first-stage slot
  // A word moved in from outside is marked for refill, and everything else keeps its state.
  // The overlay bit moves only with the code word across the epoch, and takes the direction of
  // the code, because with an overlay of two bits its previous and next bits are the same one.
  always_comb begin
    ctrl_t     sel_ctrl;
    contents_t sel_contents;

    sel_ctrl = ctrl_span[slot_i];
    sel_contents = contents_span[slot_i];

    code_same = word_i == sel_ctrl.word[PosCur];
    code_forward = word_i == sel_ctrl.word[PosNext];
    code_back = word_i == sel_ctrl.word[PosPrev];
    overlay_same = overlay_index_i == sel_ctrl.bit_index[PosCur];
    overlay_forward = !overlay_same && code_forward
        && overlay_index_i == sel_ctrl.bit_index[PosNext];
    overlay_back = !overlay_same && code_back && overlay_index_i == sel_ctrl.bit_index[PosPrev];
    config_change = code_ms_i != sel_ctrl.code_ms || overlay_len_i != sel_ctrl.overlay_len;
    jump = !(code_same || code_forward || code_back);
    overlay_jump = !(overlay_same || overlay_forward || overlay_back);
    rebuild = load_i || config_change || jump;

    move_ctrl = sel_ctrl;
    move_contents = sel_contents;
    if (rebuild) begin
      move_ctrl.word = {word_next, word_i, word_prev};
      move_ctrl.bit_index = {bit_next, overlay_index_i, bit_prev};
      for (int r = 0; r < NumRegions; r++) begin
        for (int p = 0; p < NumPos; p++) begin
          move_ctrl.state[r][p] = WordNeed;
        end
      end
      move_ctrl.code_ms = code_ms_i;
      move_ctrl.overlay_len = overlay_len_i;
      move_ctrl.resync = !load_i;
    end else begin
      if (!code_same && code_forward) begin
        move_ctrl.word = {word_next, sel_ctrl.word[PosNext], sel_ctrl.word[PosCur]};
        move_contents.pilot = {
          sel_contents.pilot[PosNext], sel_contents.pilot[PosNext], sel_contents.pilot[PosCur]
        };
        move_contents.data = {
          sel_contents.data[PosNext], sel_contents.data[PosNext], sel_contents.data[PosCur]
        };
        for (int r = RegionPilot; r <= RegionData; r++) begin
          move_ctrl.state[r][PosPrev] = sel_ctrl.state[r][PosCur];
          move_ctrl.state[r][PosCur]  = sel_ctrl.state[r][PosNext];
          move_ctrl.state[r][PosNext] = WordNeed;
        end
      end else if (!code_same && code_back) begin
        move_ctrl.word = {sel_ctrl.word[PosCur], sel_ctrl.word[PosPrev], word_prev};
        move_contents.pilot = {
          sel_contents.pilot[PosCur], sel_contents.pilot[PosPrev], sel_contents.pilot[PosPrev]
        };
        move_contents.data = {
          sel_contents.data[PosCur], sel_contents.data[PosPrev], sel_contents.data[PosPrev]
        };
        for (int r = RegionPilot; r <= RegionData; r++) begin
          move_ctrl.state[r][PosNext] = sel_ctrl.state[r][PosCur];
          move_ctrl.state[r][PosCur]  = sel_ctrl.state[r][PosPrev];
          move_ctrl.state[r][PosPrev] = WordNeed;
        end
      end
      // Refetch the three overlay bits after an overlay step and keep the code words
      if (overlay_jump) begin
        move_ctrl.bit_index = {bit_next, overlay_index_i, bit_prev};
        for (int p = 0; p < NumPos; p++) begin
          move_ctrl.state[RegionOverlay][p] = WordNeed;
        end
      end else if (overlay_forward) begin
        move_ctrl.bit_index = {bit_next, sel_ctrl.bit_index[PosNext], sel_ctrl.bit_index[PosCur]};
        move_contents.overlay = {
          sel_contents.overlay[PosNext], sel_contents.overlay[PosNext], sel_contents.overlay[PosCur]
        };
        move_ctrl.state[RegionOverlay][PosPrev] = sel_ctrl.state[RegionOverlay][PosCur];
        move_ctrl.state[RegionOverlay][PosCur] = sel_ctrl.state[RegionOverlay][PosNext];
        move_ctrl.state[RegionOverlay][PosNext] = WordNeed;
      end else if (overlay_back) begin
        move_ctrl.bit_index = {sel_ctrl.bit_index[PosCur], sel_ctrl.bit_index[PosPrev], bit_prev};
        move_contents.overlay = {
          sel_contents.overlay[PosCur], sel_contents.overlay[PosPrev], sel_contents.overlay[PosPrev]
        };
        move_ctrl.state[RegionOverlay][PosNext] = sel_ctrl.state[RegionOverlay][PosCur];
        move_ctrl.state[RegionOverlay][PosCur] = sel_ctrl.state[RegionOverlay][PosPrev];
        move_ctrl.state[RegionOverlay][PosPrev] = WordNeed;
      end
    end
  end

  // Register the returning refill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_slot_q  <= '0;
      rsp_tag_q   <= '0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= refill_rsp_i.valid;
      if (refill_rsp_i.valid) begin
        rsp_slot_q <= refill_rsp_i.slot;
        rsp_tag_q  <= refill_rsp_i.tag;
        rsp_data_q <= refill_rsp_i.data;
      end
    end
  end

  // Route the word by the identity its tag recorded
  // Matching on identity drops a word that has left the window while in flight.
  assign flight = table_q[rsp_tag_q];
  assign rsp_same_slot = move_i && slot_i == rsp_slot_q;

  always_comb begin
    rsp_ctrl = rsp_same_slot ? move_ctrl : ctrl_span[rsp_slot_q];
    rsp_contents = rsp_same_slot ? move_contents : contents_span[rsp_slot_q];
    for (int p = 0; p < NumPos; p++) begin
      unique case (flight.region)
        RegionWidth'(RegionPilot): begin
          if (rsp_ctrl.state[RegionPilot][p] == WordWait
              && rsp_ctrl.word[p] == CodeWordWidth'(flight.index)) begin
            rsp_ctrl.state[RegionPilot][p] = WordValid;
            rsp_contents.pilot[p] = rsp_data_q;
          end
        end
        RegionWidth'(RegionData): begin
          if (rsp_ctrl.state[RegionData][p] == WordWait
              && rsp_ctrl.word[p] == CodeWordWidth'(flight.index)) begin
            rsp_ctrl.state[RegionData][p] = WordValid;
            rsp_contents.data[p] = rsp_data_q;
          end
        end
        default: begin
          if (rsp_ctrl.state[RegionOverlay][p] == WordWait
              && rsp_ctrl.bit_index[p] == flight.index) begin
            rsp_ctrl.state[RegionOverlay][p] = WordValid;
            rsp_contents.overlay[p] = rsp_data_q[flight.index[WordBitWidth-1:0]];
          end
        end
      endcase
    end
  end

  // Collect the words each slot still has to fetch
  // The first-stage slot is skipped because its window may shift in this cycle.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int p = 0; p < NumPos; p++) begin
          need[s][r*NumPos+p] = ctrl_q[s].state[r][p] == WordNeed;
        end
      end
      slot_need[s]  = (|need[s]) && !(stage_valid_i && slot_i == SlotWidth'(s));
      slot_after[s] = SlotWidth'(s) > last_slot_q;
    end
  end

  // Pick a slot round-robin and its first missing word
  always_comb begin
    issue_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_need[s]) begin
        issue_slot = SlotWidth'(s);
      end
    end
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_need[s] && slot_after[s]) begin
        issue_slot = SlotWidth'(s);
      end
    end

    issue_region = '0;
    issue_pos = '0;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      for (int p = NumPos - 1; p >= 0; p--) begin
        if (need_span[issue_slot][r*NumPos+p]) begin
          issue_region = RegionWidth'(r);
          issue_pos = RegionWidth'(p);
        end
      end
    end

    issue_index = '0;
    for (int p = 0; p < NumPos; p++) begin
      if (issue_pos == RegionWidth'(p)) begin
        if (issue_region == RegionWidth'(RegionOverlay)) begin
          issue_index = ctrl_span[issue_slot].bit_index[p];
        end else begin
          issue_index = OverlayIndexWidth'(ctrl_span[issue_slot].word[p]);
        end
      end
    end
  end

  assign out_free = !req_q.valid || refill_rsp_i.ready;
  assign issue = (|slot_need) && out_free && (count_q < CountWidth'(TableDepth));

  // Hold the request until the code memory takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= '0;
      last_slot_q <= '0;
    end else begin
      if (issue) begin
        req_q.valid  <= 1'b1;
        req_q.slot   <= issue_slot;
        req_q.region <= issue_region;
        req_q.tag    <= wr_ptr_q;
        if (issue_region == RegionWidth'(RegionOverlay)) begin
          req_q.word <= CodeWordWidth'(issue_index[OverlayIndexWidth-1:WordBitWidth]);
        end else begin
          req_q.word <= CodeWordWidth'(issue_index);
        end
        last_slot_q <= issue_slot;
      end else if (refill_rsp_i.ready) begin
        req_q.valid <= 1'b0;
      end
    end
  end

  assign refill_req_o = req_q;

  // Record each refill in flight under its tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (issue) begin
        table_q[wr_ptr_q] <= '{slot: issue_slot, region: issue_region, index: issue_index};
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rsp_valid_q) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(issue) - CountWidth'(rsp_valid_q);
    end
  end

  // Merge move, returning word and issue into the next state
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      ctrl_d[s] = ctrl_q[s];
      contents_d[s] = contents_q[s];
      if (move_i && slot_i == SlotWidth'(s)) begin
        ctrl_d[s] = move_ctrl;
        contents_d[s] = move_contents;
      end
      if (rsp_valid_q && rsp_slot_q == SlotWidth'(s)) begin
        ctrl_d[s] = rsp_ctrl;
        contents_d[s] = rsp_contents;
      end
      for (int r = 0; r < NumRegions; r++) begin
        for (int p = 0; p < NumPos; p++) begin
          if (issue && issue_slot == SlotWidth'(s) && issue_region == RegionWidth'(r)
              && issue_pos == RegionWidth'(p)) begin
            ctrl_d[s].state[r][p] = WordWait;
          end
        end
      end
      if (window_complete(ctrl_d[s].state)) begin
        ctrl_d[s].resync = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // Window contents carry no reset because a word is read only in the valid state.
  always_ff @(posedge clk) begin
    contents_q <= contents_d;
  end

  // Present the window of the first-stage slot
  always_comb begin
    window_state_t view_state;
    contents_t     view_contents;

    view_state = (rsp_valid_q && rsp_same_slot) ? rsp_ctrl.state : move_ctrl.state;
    view_contents = (rsp_valid_q && rsp_same_slot) ? rsp_contents : move_contents;
    pilot_o = view_contents.pilot;
    data_o = view_contents.data[PosCur];
    overlay_o = view_contents.overlay;
    for (int p = 0; p < NumPos; p++) begin
      pilot_ready_o[p]   = view_state[RegionPilot][p] == WordValid;
      overlay_ready_o[p] = view_state[RegionOverlay][p] == WordValid;
    end
    data_ready_o = view_state[RegionData][PosCur] == WordValid;
    resync_o = (rsp_valid_q && rsp_same_slot) ? rsp_ctrl.resync : move_ctrl.resync;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  localparam int RefillLimit = cg_pkg::CG_CFG.handoff_refill * cg_pkg::CG_CFG.pacer_interval;
  localparam int AgeWidth = $clog2(RefillLimit + 2);

  logic [NumSlots-1:0][AgeWidth-1:0] load_age_q;

  // Count the cycles since each slot was loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_age_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (move_i && load_i && slot_i == SlotWidth'(s)) begin
          load_age_q[s] <= AgeWidth'(1);
        end else if (window_complete(ctrl_q[s].state)) begin
          load_age_q[s] <= '0;
        end else if (load_age_q[s] != '0 && load_age_q[s] <= AgeWidth'(RefillLimit)) begin
          load_age_q[s] <= load_age_q[s] + 1'b1;
        end
      end
    end
  end

  // Window complete within the handoff lead
  for (genvar s = 0; s < NumSlots; s++) begin : gen_complete
    assert property (@(posedge clk) disable iff (!rst_n) load_age_q[s] <= AgeWidth'(RefillLimit))
    else $error("window of slot %0d incomplete %0d cycles after its load", s, RefillLimit);
  end

  // Position moves by at most one word or overlay bit
  assert property (@(posedge clk) disable iff (!rst_n)
                   move_i && !load_i && !config_change |-> !jump && (!overlay_jump || overlay_step_i))
  else
    $error(
        "slot %0d prompt jumped from word %0d to %0d",
        slot_i,
        ctrl_span[slot_i].word[PosCur],
        word_i
    );

  // Refill request held until ready
  assert property (@(posedge clk) disable iff (!rst_n)
                   refill_req_o.valid && !refill_rsp_i.ready |=> refill_req_o.valid && $stable(
      refill_req_o
  ))
  else $error("refill request changed before ready");

  // Responses return in request order for a refill in flight
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_q |-> count_q != '0 && rsp_tag_q == rd_ptr_q &&
                       rsp_slot_q == flight.slot)
  else $error("refill response with tag %0d out of order", rsp_tag_q);

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(TableDepth))
  else $error("refill table overflow");

  // Issue only words that are missing
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> need_span[issue_slot][int'(issue_region)*NumPos+int'(issue_pos)])
  else $error("refill issued for a word that is not missing");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
