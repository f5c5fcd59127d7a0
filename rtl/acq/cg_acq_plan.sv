// Acquisition search planner

module cg_acq_plan #(
    localparam int unsigned Lanes         = cg_acq_pkg::CorrLanes,
    localparam int unsigned WindowWidth   = cg_acq_pkg::WindowWidth,
    localparam int unsigned ExponentWidth = cg_acq_pkg::ExponentWidth,
    localparam int unsigned MaxWindows    = cg_acq_pkg::MaxWindows
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           start_i,
    input  cg_acq_pkg::search_cfg_t                                        cfg_i,
    input  logic                                                           energy_done_i,
    input  logic                    [ExponentWidth-1:0]                    exponent_max_i,
    input  logic                    [   MaxWindows-1:0][ExponentWidth-1:0] exponent_i,
    output logic                                                           busy_o,
    output logic                                                           item_valid_o,
    input  logic                                                           item_ready_i,
    output logic                                                           item_frame_o,
    output logic                                                           item_pass_o,
    output cg_acq_pkg::frame_t                                             frame_o,
    output cg_acq_pkg::pass_t                                              pass_o
);

  import cg_acq_pkg::*;
  import cg_acq_twiddle_pkg::TwiddleCos;
  import cg_acq_twiddle_pkg::TwiddleSin;

  localparam int unsigned ChunkEntries = 128;
  localparam int unsigned PhaseWidth = 11;
  localparam int unsigned FrameCount = cg_acq_pkg::FrameCountWidth;
  localparam logic signed [4:0] FirstShift = -5'sd10;

  typedef logic [15:0] chunk_t[ChunkEntries];

  typedef enum logic [2:0] {
    PlanIdle,
    PlanCode,
    PlanFill,
    PlanWait,
    PlanLanes,
    PlanPass,
    PlanInsert
  } plan_state_e;

  plan_state_e                   state_q;
  // Waive the settings that the search datapath alone reads.
  // verilator lint_off UNUSEDSIGNAL
  search_cfg_t                   cfg_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [            3:0] code_blocks_q;
  logic        [            3:0] code_q;
  logic        [WindowWidth-1:0] window_q;
  logic        [            1:0] offset_q;
  logic        [            3:0] step_q;
  logic signed [            4:0] shift_bins_q;
  logic        [            4:0] block_q;
  logic        [            4:0] period_index_q;
  logic        [            3:0] slot_q;
  logic        [            1:0] pass_index_q;
  logic        [            1:0] last_pass_q;
  logic        [            1:0] lane_q;
  logic                          lane_phase_q;
  logic        [            5:0] base_q;
  logic        [ FrameCount-1:0] forward_q;
  logic        [ FrameCount-1:0] need_q;
  logic                          first_row_q;
  logic                          item_valid_q;
  logic                          item_frame_q;
  logic                          item_pass_q;
  frame_t                        frame_q;
  pass_t                         pass_q;
  // One pass is built here while the previous one waits in pass_q
  typedef struct packed {
    logic [Lanes-1:0] lane_on;
    logic [Lanes-1:0][BankWidth-1:0] signal_bank;
    logic [Lanes-1:0][CodeBankWidth-1:0] code_bank;
    logic [Lanes-1:0][15:0] cosine;
    logic [Lanes-1:0][15:0] sine;
    logic [Lanes-1:0][ExponentWidth-1:0] shift;
  } lanes_t;

  lanes_t                       lanes_q;
  logic        [           5:0] lane_window;
  logic        [           3:0] lane_pair;
  logic        [           3:0] lane_code;
  logic signed [          10:0] shift_product;
  logic        [PhaseWidth-1:0] phase_q;
  logic        [          15:0] cosine;
  logic        [          15:0] sine;
  logic signed [           4:0] last_shift_bins;
  logic                         last_row;
  logic                         last_block;
  logic                         last_step;
  logic        [           3:0] code_offset;
  logic                         take;

  // Split the phase table into chunks below the memory inference limit
  function automatic chunk_t chunk_values(int chunk, bit sine_table);
    chunk_t values;
    for (int i = 0; i < ChunkEntries; i++) begin
      values[i] = sine_table ? TwiddleSin[(chunk*ChunkEntries+i)*4] :
          TwiddleCos[(chunk*ChunkEntries+i)*4];
    end
    return values;
  endfunction

  localparam chunk_t CosLow = chunk_values(0, 1'b0);
  localparam chunk_t CosHigh = chunk_values(1, 1'b0);
  localparam chunk_t SinLow = chunk_values(0, 1'b1);
  localparam chunk_t SinHigh = chunk_values(1, 1'b1);

  // Look up C(4u) and S(4u), u = phase_q, from the octant at stride four
  always_comb begin
    logic [ 8:0] position;
    logic [ 8:0] folded;
    logic [15:0] near;
    logic [15:0] far;
    logic [15:0] t_low;
    logic [15:0] t_high;
    position = phase_q[8:0];
    folded   = position <= 9'd256 ? position : 9'(10'd512 - 10'(position));
    if (folded == 9'd256) begin
      near = TwiddleSin[1024];
      far  = TwiddleCos[1024];
    end else if (folded[7]) begin
      near = SinHigh[folded[6:0]];
      far  = CosHigh[folded[6:0]];
    end else begin
      near = SinLow[folded[6:0]];
      far  = CosLow[folded[6:0]];
    end
    // T(r) and T(2048 - r) for r = 4 position
    t_low  = position <= 9'd256 ? near : far;
    t_high = position <= 9'd256 ? far : near;
    unique case (phase_q[10:9])
      2'd0: begin
        cosine = t_high;
        sine   = t_low;
      end
      2'd1: begin
        cosine = -t_low;
        sine   = t_high;
      end
      2'd2: begin
        cosine = -t_high;
        sine   = -t_low;
      end
      default: begin
        cosine = t_low;
        sine   = -t_high;
      end
    endcase
  end

  // Locate the window and code block of the current lane
  assign lane_pair = {pass_index_q, 2'b00} + 4'(lane_q);
  assign lane_window = base_q + 6'(lane_pair);
  assign lane_code = 4'(slot_q * cfg_q.coherent) + lane_pair;
  assign shift_product = shift_bins_q * $signed({1'b0, lane_window});

  assign last_shift_bins = offset_q == 2'd0 ? 5'sd10 : 5'sd9;
  assign last_row = shift_bins_q == last_shift_bins;
  assign last_block = block_q == cfg_q.blocks - 5'd1;
  assign last_step = step_q == cfg_q.period - 4'd1;
  assign code_offset = step_q == 4'd0 ? 4'd0 : cfg_q.period - step_q;

  assign take = !item_valid_q || item_ready_i;

  // Walk the search order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= PlanIdle;
      cfg_q          <= '0;
      code_blocks_q  <= '0;
      code_q         <= '0;
      window_q       <= '0;
      offset_q       <= '0;
      step_q         <= '0;
      shift_bins_q   <= FirstShift;
      block_q        <= '0;
      period_index_q <= '0;
      slot_q         <= '0;
      pass_index_q   <= '0;
      last_pass_q    <= '0;
      lane_q         <= '0;
      lane_phase_q   <= 1'b0;
      base_q         <= '0;
      forward_q      <= '0;
      need_q         <= '0;
      first_row_q    <= 1'b0;
      item_valid_q   <= 1'b0;
      item_frame_q   <= 1'b0;
      item_pass_q    <= 1'b0;
      frame_q        <= '0;
      pass_q         <= '0;
      lanes_q        <= '0;
      phase_q        <= '0;
    end else begin
      if (item_valid_q && item_ready_i) begin
        item_valid_q <= 1'b0;
      end

      unique case (state_q)
        PlanIdle: begin
          if (start_i) begin
            cfg_q <= cfg_i;
            code_blocks_q <= 4'((cfg_i.blocks < 5'(cfg_i.per_period) ? 4'(cfg_i.blocks) :
                                 cfg_i.per_period) * cfg_i.coherent);
            code_q <= '0;
            offset_q <= '0;
            forward_q <= '0;
            last_pass_q <= 2'((cfg_i.coherent - 4'd1) >> 2);
            state_q <= PlanCode;
          end
        end

        // Code spectra first
        PlanCode: begin
          if (take) begin
            item_valid_q  <= 1'b1;
            item_frame_q  <= 1'b1;
            item_pass_q   <= 1'b0;
            frame_q       <= '0;
            frame_q.kind  <= FrameCode;
            frame_q.index <= WindowWidth'(code_q);
            frame_q.bank  <= BankWidth'(code_q);
            forward_q     <= forward_q + 1'b1;
            code_q        <= code_q + 4'd1;
            window_q      <= '0;
            if (code_q == code_blocks_q - 4'd1) begin
              state_q <= PlanFill;
            end
          end
        end

        // Fill the ring with the first windows of an offset
        PlanFill: begin
          if (take) begin
            item_valid_q      <= 1'b1;
            item_frame_q      <= 1'b1;
            item_pass_q       <= 1'b0;
            frame_q           <= '0;
            frame_q.kind      <= FrameWindow;
            frame_q.index     <= window_q;
            frame_q.bank      <= BankWidth'(window_q);
            frame_q.frequency <= cfg_q.doppler + 32'(WindowStep) * 32'(offset_q);
            forward_q         <= forward_q + 1'b1;
            window_q          <= window_q + 1'b1;
            if (window_q == WindowWidth'(cfg_q.span) - 1'b1) begin
              step_q         <= '0;
              shift_bins_q   <= FirstShift;
              block_q        <= '0;
              period_index_q <= '0;
              slot_q         <= '0;
              pass_index_q   <= '0;
              first_row_q    <= 1'b1;
              need_q         <= forward_q + 1'b1;
              state_q        <= PlanWait;
            end
          end
        end

        // Hold the passes until the window exponents are known
        PlanWait: begin
          base_q <= 6'(step_q) + 6'(period_index_q * cfg_q.period) + 6'(slot_q * cfg_q.coherent);
          if (energy_done_i) begin
            lane_q       <= '0;
            lane_phase_q <= 1'b0;
            state_q      <= PlanLanes;
          end
        end

        // Fill in the lanes one at a time, two cycles each
        PlanLanes: begin
          if (!lane_phase_q) begin
            phase_q <= PhaseWidth'((shift_product <<< 10) - shift_product);
            lanes_q.lane_on[lane_q] <= lane_pair < cfg_q.coherent;
            lanes_q.signal_bank[lane_q] <= lane_window >= 6'(SignalBanks) ?
                BankWidth'(lane_window - 6'(SignalBanks)) : BankWidth'(lane_window);
            lanes_q.code_bank[lane_q] <= CodeBankWidth'(lane_code);
            lanes_q.shift[lane_q] <= lane_pair < cfg_q.coherent ?
                exponent_max_i - exponent_i[lane_window[4:0]] : '0;
            lane_phase_q <= 1'b1;
          end else begin
            lanes_q.cosine[lane_q] <= cosine;
            lanes_q.sine[lane_q]   <= sine;
            lane_phase_q           <= 1'b0;
            lane_q                 <= lane_q + 2'd1;
            if (lane_q == 2'(Lanes - 1)) begin
              state_q <= PlanPass;
            end
          end
        end

        // Offer the pass, with the inverse frame after the last one of a block
        PlanPass: begin
          if (take) begin
            item_valid_q        <= 1'b1;
            item_pass_q         <= 1'b1;
            item_frame_q        <= pass_index_q == last_pass_q;
            pass_q.lane_on      <= lanes_q.lane_on;
            pass_q.signal_bank  <= lanes_q.signal_bank;
            pass_q.code_bank    <= lanes_q.code_bank;
            pass_q.cosine       <= lanes_q.cosine;
            pass_q.sine         <= lanes_q.sine;
            pass_q.shift        <= lanes_q.shift;
            pass_q.shift_bins   <= shift_bins_q;
            pass_q.partial_in   <= pass_index_q != 2'd0;
            pass_q.partial_out  <= pass_index_q != last_pass_q;
            pass_q.to_fft       <= pass_index_q == last_pass_q;
            pass_q.need         <= need_q;
            frame_q             <= '0;
            frame_q.kind        <= FrameInverse;
            frame_q.offset      <= CellPhaseWidth'(code_offset * 16'(SamplesPerMs));
            frame_q.bin         <= CellBinWidth'({shift_bins_q, 2'b00}) + CellBinWidth'(offset_q);
            frame_q.first       <= block_q == 5'd0;
            frame_q.last        <= last_block;
            frame_q.final_frame <= last_block && last_row && last_step && offset_q == 2'd3;
            state_q             <= PlanWait;
            if (pass_index_q != last_pass_q) begin
              pass_index_q <= pass_index_q + 2'd1;
            end else begin
              pass_index_q <= '0;
              if (!last_block) begin
                block_q <= block_q + 5'd1;
                if (slot_q == cfg_q.per_period - 4'd1) begin
                  slot_q         <= '0;
                  period_index_q <= period_index_q + 5'd1;
                end else begin
                  slot_q <= slot_q + 4'd1;
                end
              end else begin
                block_q        <= '0;
                slot_q         <= '0;
                period_index_q <= '0;
                if (first_row_q && !last_step) begin
                  state_q <= PlanInsert;
                end
                first_row_q <= 1'b0;
                if (!last_row) begin
                  shift_bins_q <= shift_bins_q + 5'sd1;
                end else if (!last_step) begin
                  shift_bins_q <= FirstShift;
                  step_q       <= step_q + 4'd1;
                  first_row_q  <= 1'b1;
                  need_q       <= forward_q;
                end else if (offset_q != 2'd3) begin
                  offset_q <= offset_q + 2'd1;
                  window_q <= '0;
                  state_q  <= PlanFill;
                end else begin
                  state_q <= PlanIdle;
                end
              end
            end
          end
        end

        // Place the next step's window after the first row of a step
        PlanInsert: begin
          if (take) begin
            item_valid_q <= 1'b1;
            item_frame_q <= 1'b1;
            item_pass_q <= 1'b0;
            frame_q <= '0;
            frame_q.kind <= FrameWindow;
            frame_q.index <= WindowWidth'(step_q) + WindowWidth'(cfg_q.span);
            frame_q.bank      <= WindowWidth'(step_q) + WindowWidth'(cfg_q.span) >=
                WindowWidth'(SignalBanks) ? BankWidth'(WindowWidth'(step_q) +
                WindowWidth'(cfg_q.span) - WindowWidth'(SignalBanks)) :
                BankWidth'(WindowWidth'(step_q) + WindowWidth'(cfg_q.span));
            frame_q.frequency <= cfg_q.doppler + 32'(WindowStep) * 32'(offset_q);
            forward_q <= forward_q + 1'b1;
            state_q <= PlanWait;
          end
        end

        default: state_q <= PlanIdle;
      endcase
    end
  end

  assign busy_o       = state_q != PlanIdle || item_valid_q;
  assign item_valid_o = item_valid_q;
  assign item_frame_o = item_frame_q;
  assign item_pass_o  = item_pass_q;
  assign frame_o      = frame_q;
  assign pass_o       = pass_q;

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never start a search while one is planned
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == PlanIdle)
  else $error("cg_acq_plan: start while busy");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
