// Tracking-loop processor

module cg_tlp #(
    parameter type dump_t = cg_pkg::cg_dump_t,
    parameter type result_t = cg_pkg::cg_tlp_result_t,
    parameter type reg_req_t = cg_pkg::cg_reg_req_t,
    parameter type reg_rsp_t = cg_pkg::cg_reg_rsp_t,
    parameter type hold_t = cg_pkg::cg_coef_hold_t,
    parameter type uses_t = cg_pkg::cg_coef_uses_t
) (
    input  logic     clk,
    input  logic     rst_n,
    // The replica settings and the period count of a dump are not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t    dump_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     dump_valid_i,
    output logic     dump_ready_o,
    output result_t  result_o,
    output logic     result_valid_o,
    input  logic     result_ready_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  hold_t    coef_hold_i,
    input  uses_t    coef_use_i
);

  import cg_pkg::*;
  import cg_tlp_pkg::*;

  localparam int CoefAddrWidth = $clog2(NumChannels * CoefWordsPerChannel);
  localparam int MaxLatency = 256;
  localparam int AgeWidth = $clog2(MaxLatency) + 1;

  // Load cycles after the dump is taken
  localparam logic [PhaseWidth-1:0] PhaseState = PhaseWidth'(StateReady - 1);
  localparam logic [PhaseWidth-1:0] PhaseRails = PhaseWidth'(RailsReady - 1);
  localparam logic [PhaseWidth-1:0] PhaseCoefFirst = PhaseWidth'(CoefReady - 2);
  localparam logic [PhaseWidth-1:0] PhaseCoefLast = PhaseWidth'(CoefReady - 2 + NumCoefs - 1);

  // tlp_mode fields
  localparam int ModeCombine = 2;
  localparam int ModeCarrierLow = 3;
  localparam int ModeCarrierHigh = 4;
  localparam int ModeAssist = 5;
  localparam int ModeSet = 6;
  localparam int ModeClosedLoop = 7;

  // Carrier bits of tlp_mode in the acquiring states: set 0, assist on, Costas
  localparam logic [ModeSet:ModeCarrierLow] AcquireCarrierMode = 4'b0100;

  typedef logic [ContextWidth-1:0] context_t;

  // Dump fields kept by a context
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [SampleWidth-1:0] sample;
    logic [CmdSeqWidth-1:0] cmd_seq;
    logic restart;
    logic [TlpModeWidth-1:0] tlp_mode;
    logic coef_bank;
    logic [DumpMsWidth-1:0] dump_ms;
    logic overlay_wipe;
    logic [StateWidth-1:0] state;
    logic [MsInCodeWidth-1:0] ms_in_code;
    logic [OverlayIndexWidth-1:0] overlay_index;
    logic overlay_bit;
    logic [MsInCodeWidth-1:0] code_ms;
    logic [OverlayLenWidth-1:0] overlay_len;
    logic signed [TapOffsetWidth-1:0] off_ve;
    logic signed [TapOffsetWidth-1:0] off_vl;
    logic saturated;
  } meta_t;

  // Context started some frames ago
  typedef struct packed {
    logic valid;
    context_t context_index;
  } start_t;

  logic [PhaseWidth-1:0] phase_q;
  logic [PhaseWidth-1:0] next_phase;
  logic [FrameCycles-1:0] phase_select;
  instr_t next_instr;
  instr_t instr_q;
  start_t [NumStages-1:0] start_q;

  logic [NumContexts-1:0] busy_q;
  logic [NumContexts-1:0] done_q;
  context_t head_q;
  context_t tail_q;
  meta_t [NumContexts-1:0] context_meta_q;
  mode_t [NumContexts-1:0] mode_q;
  logic [NumContexts-1:0][ExponentWidth-1:0] exponent_q;

  logic frame_start;
  logic acquiring;
  logic [TlpModeWidth-1:0] dump_mode;
  logic conflict;
  logic take;
  logic pop;

  start_t loading;
  logic [ChannelWidth-1:0] loading_channel;
  logic loading_restart;
  logic loading_coast;
  logic [TlpModeWidth-1:0] loading_mode;
  logic loading_bank;
  logic load_state;
  logic load_rails;
  logic coef_read;
  logic coef_write_q;
  logic [CoefIndexWidth-1:0] coef_index_q;
  context_t coef_context_q;
  logic [CoefIndexWidth-1:0] coef_index;
  logic [CoefAddrWidth-1:0] coef_addr;
  logic [CoefWidth-1:0] coef_word;
  cg_coef_use_t coef_done;

  loop_state_t stored_state;
  loop_state_t start_state;
  mode_t start_mode;
  logic [ExponentWidth-1:0] exponent;
  logic [NumRails-1:0][RailWidth-1:0] rails;
  scalars_t scalars;

  logic [1:0] mul_issue;
  context_t [1:0] mul_context;
  logic alu_issue;
  context_t alu_context;
  logic cd_issue;
  context_t cd_context;
  logic retire;
  logic state_ready;
  context_t retire_context;

  logic [3:0][ContextWidth-1:0] factor_context;
  reg_addr_t [3:0] factor_addr;
  logic [3:0][DataWidth-1:0] factor_data;
  reg_addr_t [2:0] alu_addr;
  logic [2:0][DataWidth-1:0] alu_data;
  reg_addr_t [1:0] vector_addr;
  logic [1:0][DataWidth-1:0] vector_data;
  view_t [NumContexts-1:0] view;

  write_t [1:0] mul_wr;
  write_t alu_wr;
  write_t cordic_wr;
  write_t div_wr;

  logic [1:0] mul_wr_valid;
  context_t [1:0] mul_wr_context;
  reg_addr_t [1:0] mul_wr_dst;
  logic signed [1:0][ProductWidth-1:0] mul_wr_data;
  logic alu_wr_valid;
  context_t alu_wr_context;
  reg_addr_t alu_wr_dst;
  logic signed [DataWidth-1:0] alu_wr_data;
  logic cordic_wr_valid;
  context_t cordic_wr_context;
  reg_addr_t cordic_wr_dst;
  logic signed [AngleWidth-1:0] cordic_wr_data;
  logic div_wr_valid;
  context_t div_wr_context;
  reg_addr_t div_wr_dst;
  logic signed [CodeErrorWidth-1:0] div_wr_data;

  loop_state_t retire_state;

  // Check the program once
  if (SlotFaults != 0) begin : gen_slot_fault
    $error(
        "cg_tlp: %0d slots of the program are claimed twice or fall outside the frames", SlotFaults
    );
  end
  if (NumContexts < NumStages || NumContexts != 2 ** ContextWidth) begin : gen_context_fault
    $error("cg_tlp: %0d contexts cannot cover %0d stages in turn", NumContexts, NumStages);
  end
  if (int'(RetireCycle) >= MaxLatency) begin : gen_latency_fault
    $error("cg_tlp: retirement at cycle %0d exceeds the latency budget", RetireCycle);
  end

  // Pick one operand part for a multiplier
  // Factors are at most 34 bits wide, so the top of the register is never read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [FactorWidth-1:0] factor(input logic [DataWidth-1:0] value,
                                                           input part_e part);
    unique case (part)
      PartHigh:     return value[33:16];
      PartLow:      return {2'b00, value[15:0]};
      PartMantissa: return {{2{value[15]}}, value[15:0]};
      default:      return value[FactorWidth-1:0];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Count the frame phase
  // The counter leaves reset at the last phase, so no dump is taken in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseWidth'(FrameCycles - 1);
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Decode the next micro-instruction from the program columns
  // Each instruction bit is the OR of the phase decode over the phases where the bit is set.
  // Indexing the table directly makes synthesis infer a 7,744-bit ROM, which the flow refuses.
  assign next_phase   = phase_q + 1'b1;
  assign phase_select = FrameCycles'(1) << next_phase;

  always_comb begin
    for (int i = 0; i < InstrWidth; i++) begin
      next_instr[i] = |(phase_select & RomColumns[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_q <= '0;
    end else begin
      instr_q <= next_instr;
    end
  end

  assign frame_start = phase_q == '0;

  // Take a dump at a frame start into the next free context
  // A dump whose channel still has a context that has not written its state back waits, so a
  // channel's state is never read before the previous dump of that channel has written it.
  always_comb begin
    conflict = 1'b0;
    for (int index = 0; index < NumContexts; index++) begin
      if (busy_q[index] && !done_q[index] && context_meta_q[index].channel == dump_i.channel) begin
        conflict = 1'b1;
      end
    end
  end

  assign dump_ready_o = frame_start && state_ready && !busy_q[tail_q] && !conflict;
  assign take = dump_valid_i && dump_ready_o;

  // Track the contexts started in the last frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (frame_start) begin
      start_q[0] <= '{valid: take, context_index: tail_q};
      for (int stage = 1; stage < NumStages; stage++) begin
        start_q[stage] <= start_q[stage-1];
      end
    end
  end

  // Force the pull-in carrier loop while the channel acquires
  always_comb begin
    acquiring = dump_i.state inside {CH_PULL_IN, CH_OVERLAY, CH_REACQ};
    dump_mode = dump_i.settings.tlp_mode;
    if (acquiring) begin
      dump_mode[ModeSet:ModeCarrierLow] = AcquireCarrierMode;
    end
  end

  // Keep the dump fields of the context
  always_ff @(posedge clk) begin
    if (take) begin
      context_meta_q[tail_q] <= '{
          channel: dump_i.channel,
          sample : dump_i.sample,
          cmd_seq: dump_i.cmd_seq,
          restart: dump_i.restart,
          tlp_mode: dump_mode,
          coef_bank: dump_i.settings.coef_bank,
          dump_ms: dump_i.dump_ms,
          overlay_wipe: dump_i.overlay_wipe,
          state: dump_i.state,
          ms_in_code: dump_i.ms_in_code,
          overlay_index: dump_i.overlay_index,
          overlay_bit: dump_i.overlay_bit,
          code_ms: dump_i.settings.code_ms,
          overlay_len: dump_i.settings.overlay_len,
          off_ve: dump_i.settings.off_ve,
          off_vl: dump_i.settings.off_vl,
          saturated: dump_i.saturated
      };
    end
  end

  assign scalars = '{
          rho: dump_i.settings.rho,
          beta: dump_i.settings.beta,
          carr_freq: dump_i.carr_freq,
          code_freq: dump_i.code_freq
      };

  // Normalize the dump
  cg_tlp_norm u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_i    (take),
      .acc_i     (dump_i.acc),
      .exponent_o(exponent),
      .rails_o   (rails)
  );

  // Read the loop state, cleared by a restart
  assign loading = start_q[0];
  assign loading_channel = context_meta_q[loading.context_index].channel;
  assign loading_restart = context_meta_q[loading.context_index].restart;
  assign loading_coast = context_meta_q[loading.context_index].state == StateWidth'(CH_REACQ);
  assign loading_mode = context_meta_q[loading.context_index].tlp_mode;
  assign loading_bank = context_meta_q[loading.context_index].coef_bank;
  assign load_state = loading.valid && phase_q == PhaseState;
  assign load_rails = loading.valid && phase_q == PhaseRails;

  // Read the state on the take, so it is ready in the load phase
  if (PhaseState != PhaseWidth'(1)) begin : gen_state_phase
    $error("cg_tlp: the state RAM answers in phase 1, not in the load phase %0d", PhaseState);
  end

  cg_tlp_state u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready_o     (state_ready),
      .rd_valid_i  (take),
      .rd_channel_i(dump_i.channel),
      .rd_state_o  (stored_state),
      .wr_valid_i  (retire),
      .wr_channel_i(context_meta_q[retire_context].channel),
      .wr_state_i  (retire_state)
  );

  // Clear the integrators of a coasting channel
  // In reacquisition the controller replaces the words of every update by its frozen words, so
  // the rate and code integrators must not carry into the update that ends the reacquisition.
  // The previous prompt is kept for the FLL.
  always_comb begin
    start_state = stored_state;
    if (loading_restart) begin
      start_state = '0;
    end else if (loading_coast) begin
      start_state.rate = '0;
      start_state.prop = '0;
    end
  end

  // Decode the mode
  always_comb begin
    start_mode.combine = loading_mode[ModeCombine];
    start_mode.power = loading_mode[1:0] == 2'd1;
    start_mode.double_delta = loading_mode[1:0] == 2'd2;
    start_mode.tm61 = loading_mode[1:0] == 2'd3;
    start_mode.phase_on = !loading_mode[ModeCarrierHigh];
    start_mode.four_quadrant = loading_mode[ModeCarrierHigh:ModeCarrierLow] == 2'd1;
    start_mode.fll_on = start_state.prev_valid &&
        (loading_mode[ModeAssist] || loading_mode[ModeCarrierHigh]);
  end

  always_ff @(posedge clk) begin
    if (load_state) begin
      mode_q[loading.context_index] <= start_mode;
    end
    if (load_rails) begin
      exponent_q[loading.context_index] <= exponent;
    end
  end

  // Read the coefficients of the set, one word per cycle
  assign coef_read  = loading.valid && phase_q >= PhaseCoefFirst && phase_q <= PhaseCoefLast;
  assign coef_index = CoefIndexWidth'(phase_q - PhaseCoefFirst);
  assign coef_addr  = {loading_channel, loading_bank, loading_mode[ModeSet], coef_index};

  // Free the bank of a dump when its result leaves
  always_comb begin
    coef_done           = '0;
    coef_done.valid     = pop;
    coef_done.channel   = context_meta_q[head_q].channel;
    coef_done.coef_bank = context_meta_q[head_q].coef_bank;
  end

  cg_tlp_coef #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .hold_t   (hold_t),
      .uses_t   (uses_t)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .tlp_req_i  (coef_read),
      .tlp_addr_i (coef_addr),
      .tlp_rdata_o(coef_word),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o),
      .hold_i     (coef_hold_i),
      .emit_i     (coef_use_i),
      .done_i     (coef_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_write_q <= 1'b0;
    end else begin
      coef_write_q <= coef_read;
    end
  end

  always_ff @(posedge clk) begin
    coef_index_q   <= coef_index;
    coef_context_q <= loading.context_index;
  end

  // Issue the slots of the micro-instruction to their contexts
  always_comb begin
    for (int unit = 0; unit < 2; unit++) begin
      mul_issue[unit]   = instr_q.mul[unit].valid && start_q[instr_q.mul[unit].stage].valid;
      mul_context[unit] = start_q[instr_q.mul[unit].stage].context_index;
    end
    alu_issue = instr_q.alu.valid && start_q[instr_q.alu.stage].valid;
    alu_context = start_q[instr_q.alu.stage].context_index;
    cd_issue = instr_q.cd.valid && start_q[instr_q.cd.stage].valid;
    cd_context = start_q[instr_q.cd.stage].context_index;
    retire = instr_q.retire.valid && start_q[instr_q.retire.stage].valid;
    retire_context = start_q[instr_q.retire.stage].context_index;
  end

  // Read the operands
  always_comb begin
    for (int unit = 0; unit < 2; unit++) begin
      factor_context[2*unit]   = mul_context[unit];
      factor_context[2*unit+1] = mul_context[unit];
      factor_addr[2*unit]      = instr_q.mul[unit].a;
      factor_addr[2*unit+1]    = instr_q.mul[unit].b;
    end
    alu_addr    = {instr_q.alu.c, instr_q.alu.b, instr_q.alu.a};
    vector_addr = {instr_q.cd.b, instr_q.cd.a};
  end

  cg_tlp_regfile u_regfile (
      .clk              (clk),
      .rst_n            (rst_n),
      .scalars_valid_i  (take),
      .scalars_context_i(tail_q),
      .scalars_i        (scalars),
      .state_valid_i    (load_state),
      .state_context_i  (loading.context_index),
      .state_i          (start_state),
      .rails_valid_i    (load_rails),
      .rails_context_i  (loading.context_index),
      .rails_i          (rails),
      .coef_valid_i     (coef_write_q),
      .coef_context_i   (coef_context_q),
      .coef_index_i     (coef_index_q),
      .coef_i           (coef_word),
      .mul0_wr_i        (mul_wr[0]),
      .mul1_wr_i        (mul_wr[1]),
      .alu_wr_i         (alu_wr),
      .cordic_wr_i      (cordic_wr),
      .div_wr_i         (div_wr),
      .factor_context_i (factor_context),
      .factor_addr_i    (factor_addr),
      .factor_data_o    (factor_data),
      .alu_context_i    (alu_context),
      .alu_addr_i       (alu_addr),
      .alu_data_o       (alu_data),
      .vector_context_i (cd_context),
      .vector_addr_i    (vector_addr),
      .vector_data_o    (vector_data),
      .view_o           (view)
  );

  // Multipliers
  for (genvar unit = 0; unit < 2; unit++) begin : gen_mul
    cg_tlp_mul u_mul (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (mul_issue[unit]),
        .context_i   (mul_context[unit]),
        .dst_i       (instr_q.mul[unit].dst),
        .a_i         (factor(factor_data[2*unit], instr_q.mul[unit].a_part)),
        .b_i         (factor(factor_data[2*unit+1], instr_q.mul[unit].b_part)),
        .wr_valid_o  (mul_wr_valid[unit]),
        .wr_context_o(mul_wr_context[unit]),
        .wr_dst_o    (mul_wr_dst[unit]),
        .wr_data_o   (mul_wr_data[unit])
    );

    assign mul_wr[unit] = '{
            valid: mul_wr_valid[unit],
            context_index: mul_wr_context[unit],
            dst: mul_wr_dst[unit],
            data: DataWidth'($signed(mul_wr_data[unit]))
        };
  end

  // ALU
  cg_tlp_alu u_alu (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (alu_issue),
      .context_i   (alu_context),
      .dst_i       (instr_q.alu.dst),
      .op_i        (instr_q.alu.op),
      .cond_i      (instr_q.alu.cond),
      .clamp_i     (instr_q.alu.clamp),
      .mode_i      (mode_q[alu_context]),
      .a_i         (alu_data[0]),
      .b_i         (alu_data[1]),
      .c_i         (alu_data[2]),
      .wr_valid_o  (alu_wr_valid),
      .wr_context_o(alu_wr_context),
      .wr_dst_o    (alu_wr_dst),
      .wr_data_o   (alu_wr_data)
  );

  assign alu_wr = '{
          valid: alu_wr_valid,
          context_index: alu_wr_context,
          dst: alu_wr_dst,
          data: alu_wr_data
      };

  // CORDIC and divider share one issue slot
  cg_tlp_cordic u_cordic (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_i        (cd_issue && instr_q.cd.op != CdDivide),
      .context_i      (cd_context),
      .dst_i          (instr_q.cd.dst),
      .four_quadrant_i(instr_q.cd.op == CdPhase && mode_q[cd_context].four_quadrant),
      .a_i            (vector_data[0]),
      .b_i            (vector_data[1]),
      .wr_valid_o     (cordic_wr_valid),
      .wr_context_o   (cordic_wr_context),
      .wr_dst_o       (cordic_wr_dst),
      .wr_data_o      (cordic_wr_data)
  );

  cg_tlp_div u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (cd_issue && instr_q.cd.op == CdDivide),
      .context_i   (cd_context),
      .dst_i       (instr_q.cd.dst),
      .numer_i     (vector_data[0]),
      .denom_i     (vector_data[1]),
      .wr_valid_o  (div_wr_valid),
      .wr_context_o(div_wr_context),
      .wr_dst_o    (div_wr_dst),
      .wr_data_o   (div_wr_data)
  );

  assign cordic_wr = '{
          valid: cordic_wr_valid,
          context_index: cordic_wr_context,
          dst: cordic_wr_dst,
          data: DataWidth'(cordic_wr_data)
      };

  assign div_wr = '{
          valid: div_wr_valid,
          context_index: div_wr_context,
          dst: div_wr_dst,
          data: DataWidth'(div_wr_data)
      };

  // Write the loop state back at retirement
  assign retire_state = '{
          rate: view[retire_context].rate,
          prop: view[retire_context].prop,
          prev_i: view[retire_context].prompt_i,
          prev_q: view[retire_context].prompt_q,
          prev_valid: 1'b1
      };

  // Retire in order and hand the results out oldest first
  assign pop = result_valid_o && result_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      done_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (take) begin
        busy_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        done_q[retire_context] <= 1'b1;
      end
      if (pop) begin
        busy_q[head_q] <= 1'b0;
        done_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Present the oldest result
  assign result_valid_o = busy_q[head_q] && done_q[head_q];

  always_comb begin
    result_o                    = '0;
    result_o.channel            = context_meta_q[head_q].channel;
    result_o.sample             = context_meta_q[head_q].sample;
    result_o.cmd_seq            = context_meta_q[head_q].cmd_seq;
    result_o.restart            = context_meta_q[head_q].restart;
    result_o.closed_loop        = context_meta_q[head_q].tlp_mode[ModeClosedLoop];
    result_o.exponent           = exponent_q[head_q];
    result_o.prompt_i           = view[head_q].prompt_i;
    result_o.prompt_q           = view[head_q].prompt_q;
    result_o.phase_error        = view[head_q].phase_error;
    result_o.freq_error         = view[head_q].freq_error;
    result_o.code_error         = view[head_q].code_error;
    result_o.carr_freq          = view[head_q].carr_freq;
    result_o.code_freq          = view[head_q].code_freq;
    result_o.carr_step          = view[head_q].carr_step;
    result_o.dump_ms            = context_meta_q[head_q].dump_ms;
    result_o.overlay_wipe       = context_meta_q[head_q].overlay_wipe;

    result_o.info.state         = context_meta_q[head_q].state;
    result_o.info.ms_in_code    = context_meta_q[head_q].ms_in_code;
    result_o.info.overlay_index = context_meta_q[head_q].overlay_index;
    result_o.info.overlay_bit   = context_meta_q[head_q].overlay_bit;
    result_o.info.code_ms       = context_meta_q[head_q].code_ms;
    result_o.info.overlay_len   = context_meta_q[head_q].overlay_len;
    result_o.info.off_ve        = context_meta_q[head_q].off_ve;
    result_o.info.off_vl        = context_meta_q[head_q].off_vl;
    result_o.info.saturated     = context_meta_q[head_q].saturated;
    result_o.info.ve_i          = view[head_q].rail_ve_i;
    result_o.info.ve_q          = view[head_q].rail_ve_q;
    result_o.info.p_i           = view[head_q].rail_p_i;
    result_o.info.p_q           = view[head_q].rail_p_q;
    result_o.info.vl_i          = view[head_q].rail_vl_i;
    result_o.info.vl_q          = view[head_q].rail_vl_q;
  end

`ifndef SYNTHESIS
  // Waive the synchronous use of the reset by the assertion disables.
  // verilator lint_off SYNCASYNCNET

  // Check that every op reads finished values
  // This walk over the program is too slow for elaboration, so it runs once at the start of
  // simulation.
  initial begin
    int faults;
    faults = source_faults();
    if (faults != 0) begin
      $fatal(1, "tlp: %0d program sources are read before they are written", faults);
    end
  end

  // Hold a dump until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(
      dump_i
  ))
  else $error("tlp: dump changed before it was taken");

  // Hold a result until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_o
  ))
  else $error("tlp: result changed before it was taken");

  // Take only into a free context and retire only a running one
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy_q[tail_q])
  else $error("tlp: dump taken into busy context %0d", tail_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   retire |-> busy_q[retire_context] && !done_q[retire_context])
  else $error("tlp: context %0d retired twice", retire_context);

  // Never issue to a context that is not running
  assert property (@(posedge clk) disable iff (!rst_n)
                   alu_issue |-> busy_q[alu_context] && !done_q[alu_context])
  else $error("tlp: ALU issue to idle context %0d", alu_context);

  assert property (@(posedge clk) disable iff (!rst_n)
                   cd_issue |-> busy_q[cd_context] && !done_q[cd_context])
  else $error("tlp: CORDIC or divider issue to idle context %0d", cd_context);

  // Read a channel's state only after every earlier dump of it has written it back
  for (genvar index = 0; index < NumContexts; index++) begin : gen_state_owner
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_state && context_t'(index) != loading.context_index |->
                     !(busy_q[index] && !done_q[index] &&
                       context_meta_q[index].channel == loading_channel))
    else $error("tlp: channel %0d state read while context %0d owns it", loading_channel, index);
  end

  // Take a waiting dump within one frame unless every context is taken, its channel is in flight
  // or the state RAM is still being cleared after reset
  logic [PhaseWidth:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!dump_valid_i || take || busy_q[tail_q] || conflict || !state_ready) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wait_q < (PhaseWidth + 1)'(FrameCycles))
  else $error("tlp: dump waited %0d cycles", wait_q);

  // Finish every dump within the latency budget
  logic [NumContexts-1:0][AgeWidth-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int index = 0; index < NumContexts; index++) begin
        if (take && tail_q == context_t'(index)) begin
          age_q[index] <= '0;
        end else if (busy_q[index] && !done_q[index]) begin
          age_q[index] <= age_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < NumContexts; index++) begin : gen_latency
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[index] && !done_q[index] |-> age_q[index] < AgeWidth'(MaxLatency))
    else $error("tlp: context %0d past the latency budget", index);
  end

  // Hand out one result per dump, in the order the dumps were taken
  logic [NumContexts-1:0][ChannelWidth+SampleWidth-1:0] order_q;
  context_t order_head_q;
  context_t order_tail_q;
  logic [ContextWidth:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (take) begin
        order_q[order_tail_q] <= {dump_i.channel, dump_i.sample};
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + (ContextWidth + 1)'(take) - (ContextWidth + 1)'(pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   pop |-> order_count_q != '0 &&
                   order_q[order_head_q] == {result_o.channel, result_o.sample})
  else $error("tlp: result for channel %0d out of order", result_o.channel);

  assert property (@(posedge clk) disable iff (!rst_n)
                   order_count_q <= (ContextWidth + 1)'(NumContexts))
  else $error("tlp: %0d dumps outstanding", order_count_q);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
