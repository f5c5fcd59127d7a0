// Acquisition search

module cg_acq_search #(
    parameter  type         acq_req_t   = cg_pkg::cg_acq_rd_req_t,
    parameter  type         acq_rsp_t   = cg_pkg::cg_acq_rd_rsp_t,
    localparam int unsigned RowWidth    = cg_acq_pkg::SnapRowWidth,
    localparam int unsigned WordWidth   = cg_acq_pkg::SnapWordWidth,
    localparam int unsigned EngineWidth = cg_pkg::EngineWidth
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start_i,
    input  cg_acq_pkg::search_cfg_t                   cfg_i,
    output logic                                      busy_o,
    output logic                                      done_o,
    output cg_acq_pkg::result_t                       result_o,
    output logic                                      snap_read_o,
    output logic                    [   RowWidth-1:0] snap_row_o,
    input  logic                    [  WordWidth-1:0] snap_data_i,
    output acq_req_t                                  rd_req_o,
    output logic                    [EngineWidth-1:0] rd_engine_o,
    input  acq_rsp_t                                  rd_rsp_i
);

  import cg_acq_pkg::*;

  // Leave the unused status outputs of the queues and units open.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned Points = FftPoints;
  localparam int unsigned PositionWidth = FftLog;
  localparam int unsigned SampleWidth = FftInWidth;
  localparam int unsigned OutWidth = FftOutWidth;
  localparam int unsigned BinWord = 2 * SpectrumWidth;
  localparam int unsigned BankWord = 2 * BinWord;
  localparam int unsigned PowerStages = 4;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned CellsPerPeriod = 81 * SamplesPerMs;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    logic [WindowWidth-1:0] index;
    logic [31:0]            frequency;
  } mix_job_t;

  typedef struct packed {
    logic [SampleWidth-1:0] re;
    logic [SampleWidth-1:0] im;
  } sample_t;

  // Reverse the twelve low bits of a bin, which gives its bank row
  function automatic bank_addr_t bank_row(logic [PositionWidth-1:0] bin);
    bank_addr_t row;
    for (int b = 0; b < BankAddrWidth; b++) begin
      row[b] = bin[BankAddrWidth-1-b];
    end
    return row;
  endfunction

  // Waive the settings that the planner alone reads.
  // verilator lint_off UNUSEDSIGNAL
  search_cfg_t                   cfg_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [WindowWidth-1:0] windows_q;
  logic                          search_q;

  // Search settings and window count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q     <= '0;
      windows_q <= '0;
    end else if (start_i) begin
      cfg_q     <= cfg_i;
      windows_q <= WindowWidth'(cfg_i.period) + WindowWidth'(cfg_i.span) - 1'b1;
    end
  end

  // Window energies for the search exponent
  typedef enum logic [1:0] {
    MixIdle,
    MixStart,
    MixRun
  } mix_state_e;

  mix_state_e                                        mix_state_q;
  logic                                              energy_active_q;
  logic                                              energy_done_q;
  logic                                              energy_mode_q;
  logic       [  WindowWidth-1:0]                    energy_window_q;
  logic       [   MaxWindows-1:0][ExponentWidth-1:0] exponent_q;
  logic       [ExponentWidth-1:0]                    exponent_max_q;
  mix_job_t                                          mix_job_q;
  logic                                              mix_queue_valid;
  logic                                              mix_queue_full;
  logic                                              mix_queue_pop;
  mix_job_t                                          mix_queue_item;
  logic                                              mix_busy;
  logic                                              mix_valid;
  logic                                              mix_ready;
  logic       [  SampleWidth-1:0]                    mix_re;
  logic       [  SampleWidth-1:0]                    mix_im;
  logic                                              mix_exponent_valid;
  logic       [ExponentWidth-1:0]                    mix_exponent;

  assign mix_queue_pop = mix_state_q == MixIdle && !energy_active_q && mix_queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_state_q     <= MixIdle;
      energy_active_q <= 1'b0;
      energy_done_q   <= 1'b0;
      energy_mode_q   <= 1'b0;
      energy_window_q <= '0;
      exponent_q      <= '0;
      exponent_max_q  <= '0;
      mix_job_q       <= '0;
    end else begin
      if (start_i) begin
        energy_active_q <= 1'b1;
        energy_done_q   <= 1'b0;
        energy_window_q <= '0;
        exponent_max_q  <= '0;
      end

      // Keep every window exponent and the largest
      if (mix_exponent_valid && energy_mode_q) begin
        exponent_q[energy_window_q] <= mix_exponent;
        if (mix_exponent > exponent_max_q) begin
          exponent_max_q <= mix_exponent;
        end
        energy_window_q <= energy_window_q + 1'b1;
      end

      unique case (mix_state_q)
        MixIdle: begin
          if (energy_active_q && !start_i) begin
            if (energy_window_q == windows_q) begin
              energy_active_q <= 1'b0;
              energy_done_q   <= 1'b1;
            end else begin
              energy_mode_q       <= 1'b1;
              mix_job_q.index     <= energy_window_q;
              mix_job_q.frequency <= '0;
              mix_state_q         <= MixStart;
            end
          end else if (mix_queue_pop) begin
            energy_mode_q <= 1'b0;
            mix_job_q     <= mix_queue_item;
            mix_state_q   <= MixStart;
          end
        end
        MixStart: mix_state_q <= MixRun;
        MixRun: begin
          if (!mix_busy && !(energy_mode_q && mix_exponent_valid)) begin
            mix_state_q <= MixIdle;
          end
        end
        default:  mix_state_q <= MixIdle;
      endcase
    end
  end

  cg_acq_mix u_mix (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_i         (mix_state_q == MixStart),
      .window_i        (mix_job_q.index),
      .frequency_i     (mix_job_q.frequency),
      .energy_only_i   (energy_mode_q),
      .busy_o          (mix_busy),
      .read_o          (snap_read_o),
      .read_row_o      (snap_row_o),
      .read_data_i     (snap_data_i),
      .valid_o         (mix_valid),
      .ready_i         (mix_ready),
      .re_o            (mix_re),
      .im_o            (mix_im),
      .last_o          (),
      .exponent_valid_o(mix_exponent_valid),
      .exponent_o      (mix_exponent)
  );

  // Planner and its queues
  logic                       plan_busy;
  logic                       item_valid;
  logic                       item_ready;
  logic                       item_frame;
  logic                       item_pass;
  frame_t                     item_frame_data;
  pass_t                      item_pass_data;
  logic                       frame_full;
  logic                       frame_valid;
  logic                       frame_pop;
  frame_t                     frame_head;
  logic                       pass_full;
  logic                       pass_valid;
  logic                       pass_pop;
  pass_t                      pass_head;
  logic                       code_queue_full;
  logic                       code_queue_valid;
  logic                       code_queue_pop;
  logic   [CodeBankWidth-1:0] code_queue_item;
  logic                       is_window;
  logic                       is_code;

  cg_acq_plan u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (start_i),
      .cfg_i         (cfg_i),
      .energy_done_i (energy_done_q),
      .exponent_max_i(exponent_max_q),
      .exponent_i    (exponent_q),
      .busy_o        (plan_busy),
      .item_valid_o  (item_valid),
      .item_ready_i  (item_ready),
      .item_frame_o  (item_frame),
      .item_pass_o   (item_pass),
      .frame_o       (item_frame_data),
      .pass_o        (item_pass_data)
  );

  assign is_window = item_frame && item_frame_data.kind == FrameWindow;
  assign is_code = item_frame && item_frame_data.kind == FrameCode;
  assign item_ready = (!item_frame || !frame_full) && (!item_pass || !pass_full) &&
      (!is_window || !mix_queue_full) && (!is_code || !code_queue_full);

  cg_acq_queue #(
      .item_t(frame_t),
      .Depth (4)
  ) u_frame_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (item_valid && item_ready && item_frame),
      .item_i (item_frame_data),
      .pop_i  (frame_pop),
      .full_o (frame_full),
      .valid_o(frame_valid),
      .item_o (frame_head),
      .count_o()
  );

  cg_acq_queue #(
      .item_t(pass_t),
      .Depth (2)
  ) u_pass_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (item_valid && item_ready && item_pass),
      .item_i (item_pass_data),
      .pop_i  (pass_pop),
      .full_o (pass_full),
      .valid_o(pass_valid),
      .item_o (pass_head),
      .count_o()
  );

  cg_acq_queue #(
      .item_t(mix_job_t),
      .Depth (2)
  ) u_mix_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (item_valid && item_ready && is_window),
      .item_i ('{index: item_frame_data.index, frequency: item_frame_data.frequency}),
      .pop_i  (mix_queue_pop),
      .full_o (mix_queue_full),
      .valid_o(mix_queue_valid),
      .item_o (mix_queue_item),
      .count_o()
  );

  cg_acq_queue #(
      .item_t(logic [CodeBankWidth-1:0]),
      .Depth (2)
  ) u_code_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (item_valid && item_ready && is_code),
      .item_i (CodeBankWidth'(item_frame_data.index)),
      .pop_i  (code_queue_pop),
      .full_o (code_queue_full),
      .valid_o(code_queue_valid),
      .item_o (code_queue_item),
      .count_o()
  );

  // Code samples of one block at a time
  logic                     code_start_q;
  logic [CodeBankWidth-1:0] code_block_q;
  logic                     code_busy;
  logic                     code_valid;
  logic                     code_ready;
  logic [  SampleWidth-1:0] code_sample;

  assign code_queue_pop = code_queue_valid && !code_busy && !code_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_start_q <= 1'b0;
      code_block_q <= '0;
    end else begin
      code_start_q <= code_queue_pop;
      if (code_queue_pop) begin
        code_block_q <= code_queue_item;
      end
    end
  end

  cg_acq_code #(
      .acq_req_t(acq_req_t),
      .acq_rsp_t(acq_rsp_t)
  ) u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (code_start_q),
      .channel_i  (cg_pkg::ChannelWidth'(cfg_q.channel)),
      .block_i    (cg_pkg::MsInCodeWidth'(code_block_q)),
      .blank_i    (cfg_q.blank),
      .busy_o     (code_busy),
      .rd_req_o   (rd_req_o),
      .rd_engine_o(rd_engine_o),
      .rd_rsp_i   (rd_rsp_i),
      .valid_o    (code_valid),
      .ready_i    (code_ready),
      .sample_o   (code_sample),
      .last_o     ()
  );

  // FFT input, registered at the engine top
  // The FFT's valid_i to valid_o path leaves no room for logic in front of
  // it, so its input handshake comes straight from flops.
  logic                        fft_ready;
  logic                        in_valid_q;
  logic                        in_inverse_q;
  sample_t                     in_sample_q;
  logic    [PositionWidth-1:0] in_count_q;
  logic                        source_valid;
  sample_t                     source_sample;
  logic                        load;
  logic                        out_queue_valid;
  logic                        out_queue_pop;
  logic    [  SampleWidth-1:0] out_queue_re;
  logic    [  SampleWidth-1:0] out_queue_im;
  logic                        desc_full;
  logic                        desc_valid;
  logic                        desc_pop;
  // Waive the frame fields that only the FFT input side reads.
  // verilator lint_off UNUSEDSIGNAL
  frame_t                      desc_head;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    source_valid  = 1'b0;
    source_sample = '0;
    unique case (frame_head.kind)
      FrameCode: begin
        source_valid  = code_valid && !code_start_q;
        source_sample = '{re: code_sample, im: '0};
      end
      FrameWindow: begin
        source_valid  = mix_valid && !energy_mode_q;
        source_sample = '{re: mix_re, im: mix_im};
      end
      default: begin
        source_valid  = out_queue_valid;
        source_sample = '{re: out_queue_re, im: out_queue_im};
      end
    endcase
  end

  assign load = frame_valid && source_valid && (!in_valid_q || fft_ready) &&
      (in_count_q != '0 || !desc_full);
  assign code_ready = load && frame_head.kind == FrameCode;
  assign mix_ready = load && frame_head.kind == FrameWindow;
  assign out_queue_pop = load && frame_head.kind == FrameInverse;
  assign frame_pop = load && in_count_q == PositionWidth'(Points - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q   <= 1'b0;
      in_inverse_q <= 1'b0;
      in_count_q   <= '0;
    end else begin
      if (load) begin
        in_valid_q   <= 1'b1;
        in_inverse_q <= frame_head.kind == FrameInverse;
        in_count_q   <= in_count_q + 1'b1;
      end else if (fft_ready) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      in_sample_q <= source_sample;
    end
  end

  cg_acq_queue #(
      .item_t(frame_t),
      .Depth (4)
  ) u_desc_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(1'b0),
      .push_i (load && in_count_q == '0),
      .item_i (frame_head),
      .pop_i  (desc_pop),
      .full_o (desc_full),
      .valid_o(desc_valid),
      .item_o (desc_head),
      .count_o()
  );

  logic                     fft_valid;
  logic [PositionWidth-1:0] fft_bin;
  logic [     OutWidth-1:0] fft_re;
  logic [     OutWidth-1:0] fft_im;

  cg_acq_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (in_valid_q),
      .ready_o  (fft_ready),
      .inverse_i(in_inverse_q),
      .re_i     (in_sample_q.re),
      .im_i     (in_sample_q.im),
      .valid_o  (fft_valid),
      .inverse_o(),
      .bin_o    (fft_bin),
      .re_o     (fft_re),
      .im_o     (fft_im)
  );

  // FFT output, registered at the engine top
  logic                            o_valid_q;
  logic        [PositionWidth-1:0] o_bin_q;
  logic signed [     OutWidth-1:0] o_re_q;
  logic signed [     OutWidth-1:0] o_im_q;
  logic        [PositionWidth-1:0] o_count_q;
  logic                            o_last;
  logic                            o_forward;
  logic                            o_inverse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid_q <= 1'b0;
      o_count_q <= '0;
    end else begin
      o_valid_q <= fft_valid;
      if (o_valid_q) begin
        o_count_q <= o_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    o_bin_q <= fft_bin;
    o_re_q  <= fft_re;
    o_im_q  <= fft_im;
  end

  assign o_last = o_valid_q && o_count_q == PositionWidth'(Points - 1);
  assign desc_pop = o_last;
  assign o_forward = o_valid_q && desc_head.kind != FrameInverse;
  assign o_inverse = o_valid_q && desc_head.kind == FrameInverse;

  // Scale forward frames into a spectrum bank
  logic        [  ExponentWidth-1:0]                    store_exponent;
  logic                                                 store_valid;
  logic signed [  SpectrumWidth-1:0]                    store_re;
  logic signed [  SpectrumWidth-1:0]                    store_im;
  logic        [                1:0]                    store_code_q;
  logic        [                1:0][    BankWidth-1:0] store_bank_q;
  logic        [                1:0][PositionWidth-1:0] store_bin_q;
  logic        [                1:0]                    store_last_q;
  logic        [        BinWord-1:0]                    store_low_q;
  logic                                                 write_valid;
  logic                                                 write_code;
  logic        [      BankWidth-1:0]                    write_bank;
  bank_addr_t                                           write_row;
  logic        [       BankWord-1:0]                    write_data;
  logic        [FrameCountWidth-1:0]                    stored_q;

  assign store_exponent = desc_head.kind == FrameCode ? ExponentWidth'(CodeExponent) :
      exponent_q[desc_head.index];

  cg_acq_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (o_forward),
      .exponent_i(store_exponent),
      .re_i      (o_re_q),
      .im_i      (o_im_q),
      .valid_o   (store_valid),
      .re_o      (store_re),
      .im_o      (store_im)
  );

  always_ff @(posedge clk) begin
    store_code_q <= {store_code_q[0], desc_head.kind == FrameCode};
    store_bank_q <= {store_bank_q[0], desc_head.bank};
    store_bin_q  <= {store_bin_q[0], o_bin_q};
    store_last_q <= {store_last_q[0], o_last};
    if (store_valid && !store_bin_q[1][PositionWidth-1]) begin
      store_low_q <= {store_im, store_re};
    end
  end

  // Write bins k and k + 4,096 together, the second arrives next
  assign write_valid = store_valid && store_bin_q[1][PositionWidth-1];
  assign write_code  = store_code_q[1];
  assign write_bank  = store_bank_q[1];
  assign write_row   = bank_row(store_bin_q[1]);
  assign write_data  = {store_im, store_re, store_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (start_i) begin
      stored_q <= '0;
    end else if (store_valid && store_last_q[1]) begin
      stored_q <= stored_q + 1'b1;
    end
  end

  // Product sum passes
  cg_acq_sum u_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .energy_done_i(energy_done_q),
      .stored_i     (stored_q),
      .pass_valid_i (pass_valid),
      .pass_i       (pass_head),
      .pass_pop_o   (pass_pop),
      .write_valid_i(write_valid),
      .write_code_i (write_code),
      .write_bank_i (write_bank),
      .write_row_i  (write_row),
      .write_data_i (write_data),
      .out_valid_o  (out_queue_valid),
      .out_pop_i    (out_queue_pop),
      .out_re_o     (out_queue_re),
      .out_im_o     (out_queue_im)
  );

  // Squared magnitudes into the non-coherent row
  logic  [   PowerStages-1:0][CellPhaseWidth-1:0] power_offset_q;
  logic  [   PowerStages-1:0][  CellBinWidth-1:0] power_bin_q;
  logic                                           cell_valid;
  cell_t                                          row_cell;
  logic  [    NoiseWidth-1:0]                     noise;
  logic                                           power_idle;
  logic  [CellPhaseWidth-1:0]                     period_samples;
  logic  [CellPhaseWidth-1:0]                     start_period_samples;

  assign period_samples = CellPhaseWidth'(cfg_q.period * 16'(SamplesPerMs));

  // The candidate list takes its wrap distance in the start cycle, before
  // cfg_q holds the new search, so it gets the period from the start request.
  assign start_period_samples = CellPhaseWidth'(cfg_i.period * 16'(SamplesPerMs));

  always_ff @(posedge clk) begin
    power_offset_q <= {power_offset_q[PowerStages-2:0], desc_head.offset};
    power_bin_q    <= {power_bin_q[PowerStages-2:0], desc_head.bin};
  end

  cg_acq_power u_power (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (start_i),
      .first_i     (desc_head.first),
      .last_i      (desc_head.last),
      .offset_i    (power_offset_q[PowerStages-1]),
      .period_i    (period_samples),
      .bin_i       (power_bin_q[PowerStages-1]),
      .valid_i     (o_inverse),
      .lag_i       (o_bin_q),
      .re_i        (o_re_q),
      .im_i        (o_im_q),
      .cell_valid_o(cell_valid),
      .cell_o      (row_cell),
      .noise_o     (noise),
      .idle_o      (power_idle)
  );

  logic  [CandEntries-1:0] entry_valid;
  cell_t [CandEntries-1:0] entry;

  cg_acq_cand u_cand (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (start_i),
      .period_i     (start_period_samples),
      .cell_valid_i (cell_valid),
      .cell_i       (row_cell),
      .entry_valid_o(entry_valid),
      .entry_o      (entry)
  );

  // Close the search and test the peaks
  typedef enum logic [1:0] {
    EndIdle,
    EndSettle,
    EndDetect,
    EndWait
  } end_state_e;

  end_state_e       end_state_q;
  logic       [4:0] settle_q;
  logic       [1:0] peak_q;
  logic             detect_done;
  logic             detected;
  result_t          result_q;
  logic             done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q    <= 1'b0;
      end_state_q <= EndIdle;
      settle_q    <= '0;
      peak_q      <= '0;
      result_q    <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        search_q <= 1'b1;
      end
      unique case (end_state_q)
        EndIdle: begin
          if (o_last && o_inverse && desc_head.final_frame) begin
            settle_q    <= '0;
            end_state_q <= EndSettle;
          end
        end
        EndSettle: begin
          if (power_idle) begin
            settle_q <= settle_q + 5'd1;
          end
          if (settle_q == 5'(SettleCycles)) begin
            peak_q            <= '0;
            end_state_q       <= EndDetect;
            result_q.noise    <= noise;
            result_q.exponent <= exponent_max_q;
            for (int p = 0; p < Peaks; p++) begin
              result_q.valid[p] <= entry_valid[p];
              result_q.peak[p]  <= entry_valid[p] ? entry[p] : '0;
            end
          end
        end
        EndDetect: end_state_q <= EndWait;
        EndWait: begin
          if (detect_done) begin
            result_q.detected[peak_q] <= detected && result_q.valid[peak_q] &&
                result_q.peak[peak_q].value != '0;
            if (peak_q == 2'(Peaks - 1)) begin
              end_state_q <= EndIdle;
              search_q    <= 1'b0;
              done_q      <= 1'b1;
            end else begin
              peak_q      <= peak_q + 2'd1;
              end_state_q <= EndDetect;
            end
          end
        end
        default:   end_state_q <= EndIdle;
      endcase
    end
  end

  cg_acq_detect u_detect (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (end_state_q == EndDetect),
      .value_i   (result_q.peak[peak_q].value),
      .cells_i   (CellCountWidth'(cfg_q.period * 22'(CellsPerPeriod))),
      .cfar_i    (cfg_q.cfar),
      .noise_i   (result_q.noise),
      .done_o    (detect_done),
      .detected_o(detected)
  );

  assign busy_o   = search_q || plan_busy;
  assign done_o   = done_q;
  assign result_o = result_q;

  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Never see an FFT output without its frame
  assert property (@(posedge clk) disable iff (!rst_n) o_valid_q |-> desc_valid)
  else $error("cg_acq_search: FFT output without a frame");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
