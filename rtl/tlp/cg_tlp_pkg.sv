// Tracking-loop processor types and program

package cg_tlp_pkg;

  // Schedule
  localparam int FrameCycles = 64;
  localparam int PhaseWidth = $clog2(FrameCycles);
  localparam int NumStages = 2;
  localparam int StageWidth = $clog2(NumStages);
  localparam int NumContexts = NumStages;
  localparam int ContextWidth = $clog2(NumContexts);

  // Value widths
  localparam int DataWidth = 50;
  localparam int AluWidth = 52;
  localparam int FactorWidth = 18;
  localparam int ProductWidth = 2 * FactorWidth;
  localparam int RailWidth = 16;
  localparam int AngleWidth = 32;
  localparam int WordWidth = 32;
  localparam int RateWidth = 48;
  localparam int CodeErrorWidth = 18;
  localparam int ExponentWidth = 4;
  localparam int NumerWidth = 35;
  localparam int DenomWidth = 33;

  // Coefficient words
  localparam int MantissaWidth = 16;
  localparam int ShiftWidth = 6;
  localparam int CoefWidth = MantissaWidth + ShiftWidth;
  localparam int NumCoefs = 7;
  localparam int CoefIndexWidth = 3;
  localparam int CoefWordsPerChannel = 32;

  // Latency from issue to the first cycle a result can be read
  localparam int MulLatency = 3;
  localparam int AluLatency = 4;
  localparam int CordicLatency = 28;
  localparam int DivLatency = 23;

  // First cycle after the dump is taken that the loaded registers can be read
  localparam int ScalarsReady = 1;
  localparam int StateReady = 2;
  localparam int RailsReady = 3;
  localparam int CoefReady = 3;

  // Loaded rails, pilot taps VE to L6 with i before q
  localparam int NumRails = 16;

  // Carrier aiding factor 2788952 split at bit 16
  localparam int AidHigh = 42;
  localparam int AidLow = 36440;

  // Register file map of one context
  localparam int RegAddrWidth = 7;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;

  localparam reg_addr_t RegZero = 0;
  localparam reg_addr_t RegAidHigh = 1;
  localparam reg_addr_t RegAidLow = 2;
  localparam reg_addr_t RegRailBase = 3;
  localparam reg_addr_t RegRho = 19;
  localparam reg_addr_t RegBeta = 20;
  localparam reg_addr_t RegCarrFreq = 21;
  localparam reg_addr_t RegCodeFreq = 22;
  localparam reg_addr_t RegRate = 23;
  localparam reg_addr_t RegProp = 24;
  localparam reg_addr_t RegPrevI = 25;
  localparam reg_addr_t RegPrevQ = 26;
  localparam reg_addr_t RegCoefBase = 27;
  localparam reg_addr_t RegProd0Base = 34;
  localparam reg_addr_t RegProd1Base = 42;
  localparam reg_addr_t RegAluBase = 50;
  localparam reg_addr_t RegAngleBase = 74;
  localparam int NumProdRegs = 8;
  localparam int NumAluRegs = 24;
  localparam int NumAngleRegs = 3;

  // Normalized rails
  localparam reg_addr_t XVeI = RegRailBase + 0;
  localparam reg_addr_t XVeQ = RegRailBase + 1;
  localparam reg_addr_t XEI = RegRailBase + 2;
  localparam reg_addr_t XEQ = RegRailBase + 3;
  localparam reg_addr_t XPI = RegRailBase + 4;
  localparam reg_addr_t XPQ = RegRailBase + 5;
  localparam reg_addr_t XLI = RegRailBase + 6;
  localparam reg_addr_t XLQ = RegRailBase + 7;
  localparam reg_addr_t XVlI = RegRailBase + 8;
  localparam reg_addr_t XVlQ = RegRailBase + 9;
  localparam reg_addr_t XE6I = RegRailBase + 10;
  localparam reg_addr_t XE6Q = RegRailBase + 11;
  localparam reg_addr_t XP6I = RegRailBase + 12;
  localparam reg_addr_t XP6Q = RegRailBase + 13;
  localparam reg_addr_t XL6I = RegRailBase + 14;
  localparam reg_addr_t XL6Q = RegRailBase + 15;

  // Coefficient words in register order
  localparam int CoefP = 0;
  localparam int CoefF = 1;
  localparam int CoefR = 2;
  localparam int CoefFf = 3;
  localparam int CoefFr = 4;
  localparam int CoefCi = 5;
  localparam int CoefCp = 6;
  localparam reg_addr_t KP = RegCoefBase + reg_addr_t'(CoefP);
  localparam reg_addr_t KF = RegCoefBase + reg_addr_t'(CoefF);
  localparam reg_addr_t KR = RegCoefBase + reg_addr_t'(CoefR);
  localparam reg_addr_t KFf = RegCoefBase + reg_addr_t'(CoefFf);
  localparam reg_addr_t KFr = RegCoefBase + reg_addr_t'(CoefFr);
  localparam reg_addr_t KCi = RegCoefBase + reg_addr_t'(CoefCi);
  localparam reg_addr_t KCp = RegCoefBase + reg_addr_t'(CoefCp);

  // Product registers
  function automatic reg_addr_t p0(input reg_addr_t index);
    return RegProd0Base + index;
  endfunction

  function automatic reg_addr_t p1(input reg_addr_t index);
    return RegProd1Base + index;
  endfunction

  // ALU registers, named after the values they hold
  localparam reg_addr_t YPI = RegAluBase + 0;
  localparam reg_addr_t YPQ = RegAluBase + 1;
  localparam reg_addr_t YEI = RegAluBase + 2;
  localparam reg_addr_t YEQ = RegAluBase + 3;
  localparam reg_addr_t YLI = RegAluBase + 4;
  localparam reg_addr_t YLQ = RegAluBase + 5;
  localparam reg_addr_t DVI = RegAluBase + 6;
  localparam reg_addr_t DVQ = RegAluBase + 7;
  localparam reg_addr_t Dot = RegAluBase + 8;
  localparam reg_addr_t Cross = RegAluBase + 9;
  localparam reg_addr_t DLeI = RegAluBase + 10;
  localparam reg_addr_t DLeQ = RegAluBase + 11;
  localparam reg_addr_t T6I = RegAluBase + 12;
  localparam reg_addr_t T6Q = RegAluBase + 13;
  localparam reg_addr_t DdI = RegAluBase + 14;
  localparam reg_addr_t DdQ = RegAluBase + 15;
  localparam reg_addr_t UI = RegAluBase + 16;
  localparam reg_addr_t UQ = RegAluBase + 17;
  localparam reg_addr_t VI = RegAluBase + 18;
  localparam reg_addr_t VQ = RegAluBase + 19;
  localparam reg_addr_t PowerE = RegAluBase + 2;
  localparam reg_addr_t PowerL = RegAluBase + 3;
  localparam reg_addr_t DenomU = RegAluBase + 4;
  localparam reg_addr_t NumerPower = RegAluBase + 5;
  localparam reg_addr_t NumerU = RegAluBase + 6;
  localparam reg_addr_t DenomPower = RegAluBase + 7;
  localparam reg_addr_t Numer = RegAluBase + 8;
  localparam reg_addr_t Denom = RegAluBase + 9;
  localparam reg_addr_t PhaseError = RegAluBase + 20;
  localparam reg_addr_t FreqError = RegAluBase + 21;
  localparam reg_addr_t TermR = RegAluBase + 10;
  localparam reg_addr_t TermF = RegAluBase + 11;
  localparam reg_addr_t CarrStep = RegAluBase + 22;
  localparam reg_addr_t TermFr = RegAluBase + 12;
  localparam reg_addr_t TermFf = RegAluBase + 13;
  localparam reg_addr_t RateNew = RegAluBase + 23;
  localparam reg_addr_t CarrSum = RegAluBase + 14;
  localparam reg_addr_t CarrFreqNew = RegAluBase + 2;
  localparam reg_addr_t TermCi = RegAluBase + 15;
  localparam reg_addr_t CarrDelta = RegAluBase + 16;
  localparam reg_addr_t TermCp = RegAluBase + 17;
  localparam reg_addr_t AidLowPart = RegAluBase + 18;
  localparam reg_addr_t Aid = RegAluBase + 19;
  localparam reg_addr_t CodeSum = RegAluBase + 4;
  localparam reg_addr_t CodeFreqNew = RegAluBase + 5;

  // Angle and quotient registers
  localparam reg_addr_t AnglePrompt = RegAngleBase + 0;
  localparam reg_addr_t AngleFll = RegAngleBase + 1;
  localparam reg_addr_t CodeError = RegAngleBase + 2;

  // Multiplier operand parts
  typedef enum logic [1:0] {
    PartFull,
    PartHigh,
    PartLow,
    PartMantissa
  } part_e;

  // ALU operations
  typedef enum logic [3:0] {
    AluAdd,
    AluSub,
    AluHalfSub,
    AluCombine,
    AluTerm,
    AluAid,
    AluShiftAdd,
    AluSelect,
    AluCodeSelect
  } alu_op_e;

  // Mode predicates of a context
  typedef enum logic [2:0] {
    CondAlways,
    CondCombine,
    CondPower,
    CondTm61,
    CondPhase,
    CondFll
  } cond_e;

  // Result saturation
  typedef enum logic [2:0] {
    ClampNone,
    ClampS16,
    ClampS32,
    ClampS48,
    ClampU32
  } clamp_e;

  // CORDIC and divider operations
  typedef enum logic [1:0] {
    CdPhase,
    CdPair,
    CdDivide
  } cd_op_e;

  // Issue slots
  typedef enum logic [2:0] {
    UnitMul0,
    UnitMul1,
    UnitAlu,
    UnitCd,
    UnitRetire
  } unit_e;

  // Mode flags decoded from tlp_mode
  typedef struct packed {
    logic combine;
    logic power;
    logic double_delta;
    logic tm61;
    logic phase_on;
    logic four_quadrant;
    logic fll_on;
  } mode_t;

  // Dump fields loaded into a context
  typedef struct packed {
    logic signed [RailWidth-1:0] rho;
    logic signed [RailWidth-1:0] beta;
    logic signed [WordWidth-1:0] carr_freq;
    logic [WordWidth-1:0] code_freq;
  } scalars_t;

  // Loop state of one channel
  typedef struct packed {
    logic signed [RateWidth-1:0] rate;
    logic signed [WordWidth-1:0] prop;
    logic signed [RailWidth-1:0] prev_i;
    logic signed [RailWidth-1:0] prev_q;
    logic prev_valid;
  } loop_state_t;

  // Values a context holds when it retires
  typedef struct packed {
    logic signed [RailWidth-1:0] rail_ve_i;
    logic signed [RailWidth-1:0] rail_ve_q;
    logic signed [RailWidth-1:0] rail_p_i;
    logic signed [RailWidth-1:0] rail_p_q;
    logic signed [RailWidth-1:0] rail_vl_i;
    logic signed [RailWidth-1:0] rail_vl_q;
    logic signed [RailWidth-1:0] prompt_i;
    logic signed [RailWidth-1:0] prompt_q;
    logic signed [AngleWidth-1:0] phase_error;
    logic signed [AngleWidth-1:0] freq_error;
    logic signed [CodeErrorWidth-1:0] code_error;
    logic signed [WordWidth-1:0] carr_freq;
    logic [WordWidth-1:0] code_freq;
    logic signed [WordWidth-1:0] carr_step;
    logic signed [RateWidth-1:0] rate;
    logic signed [WordWidth-1:0] prop;
  } view_t;

  // Register file write port
  typedef struct packed {
    logic valid;
    logic [ContextWidth-1:0] context_index;
    reg_addr_t dst;
    logic [DataWidth-1:0] data;
  } write_t;

  // One micro-operation of the program, at its cycle after the dump is taken
  typedef struct packed {
    logic [7:0] cycle;
    unit_e unit;
    alu_op_e alu_op;
    cd_op_e cd_op;
    cond_e cond;
    clamp_e clamp;
    reg_addr_t dst;
    reg_addr_t a;
    part_e a_part;
    reg_addr_t b;
    part_e b_part;
    reg_addr_t c;
  } prog_op_t;

  // Slots of one micro-instruction
  typedef struct packed {
    logic valid;
    logic [StageWidth-1:0] stage;
    reg_addr_t dst;
    reg_addr_t a;
    part_e a_part;
    reg_addr_t b;
    part_e b_part;
  } mul_slot_t;

  typedef struct packed {
    logic valid;
    logic [StageWidth-1:0] stage;
    alu_op_e op;
    cond_e cond;
    clamp_e clamp;
    reg_addr_t dst;
    reg_addr_t a;
    reg_addr_t b;
    reg_addr_t c;
  } alu_slot_t;

  typedef struct packed {
    logic valid;
    logic [StageWidth-1:0] stage;
    cd_op_e op;
    reg_addr_t dst;
    reg_addr_t a;
    reg_addr_t b;
  } cd_slot_t;

  typedef struct packed {
    logic valid;
    logic [StageWidth-1:0] stage;
  } retire_slot_t;

  typedef struct packed {
    mul_slot_t [1:0] mul;
    alu_slot_t alu;
    cd_slot_t cd;
    retire_slot_t retire;
  } instr_t;

  // Build a multiply
  function automatic prog_op_t op_mul(input logic [7:0] cycle, input unit_e unit,
                                      input reg_addr_t dst, input reg_addr_t a, input part_e a_part,
                                      input reg_addr_t b, input part_e b_part);
    prog_op_t op;
    op        = '0;
    op.cycle  = cycle;
    op.unit   = unit;
    op.dst    = dst;
    op.a      = a;
    op.a_part = a_part;
    op.b      = b;
    op.b_part = b_part;
    return op;
  endfunction

  // Build an ALU operation
  function automatic prog_op_t op_alu(input logic [7:0] cycle, input alu_op_e alu_op,
                                      input reg_addr_t dst, input reg_addr_t a, input reg_addr_t b,
                                      input reg_addr_t c, input cond_e cond, input clamp_e clamp);
    prog_op_t op;
    op        = '0;
    op.cycle  = cycle;
    op.unit   = UnitAlu;
    op.alu_op = alu_op;
    op.cond   = cond;
    op.clamp  = clamp;
    op.dst    = dst;
    op.a      = a;
    op.b      = b;
    op.c      = c;
    return op;
  endfunction

  // Build a CORDIC or divider issue
  function automatic prog_op_t op_cd(input logic [7:0] cycle, input cd_op_e cd_op,
                                     input reg_addr_t dst, input reg_addr_t a, input reg_addr_t b);
    prog_op_t op;
    op       = '0;
    op.cycle = cycle;
    op.unit  = UnitCd;
    op.cd_op = cd_op;
    op.dst   = dst;
    op.a     = a;
    op.b     = b;
    return op;
  endfunction

  // Build the retirement
  function automatic prog_op_t op_retire(input logic [7:0] cycle);
    prog_op_t op;
    op       = '0;
    op.cycle = cycle;
    op.unit  = UnitRetire;
    return op;
  endfunction

  // Registers read at retirement
  localparam int NumRetired = 10;
  localparam reg_addr_t Retired[NumRetired] = '{
      YPI,
      YPQ,
      PhaseError,
      FreqError,
      CodeError,
      CarrFreqNew,
      CodeFreqNew,
      CarrStep,
      RateNew,
      TermCp
  };

  // Program of one dump
  localparam int NumOps = 89;
  localparam logic [7:0] RetireCycle = 110;

  // The table keeps one op per line, which the formatter would break after a comment.
  // verilog_format: off
  localparam prog_op_t Program[NumOps] = '{
      // Combine E, P and L
      op_mul(3, UnitMul0, p0(0), RegRho, PartFull, XPI, PartFull),
      op_mul(3, UnitMul1, p1(0), RegBeta, PartFull, XP6I, PartFull),
      op_mul(4, UnitMul0, p0(1), RegRho, PartFull, XPQ, PartFull),
      op_mul(4, UnitMul1, p1(1), RegBeta, PartFull, XP6Q, PartFull),
      op_mul(5, UnitMul0, p0(2), RegRho, PartFull, XEI, PartFull),
      op_mul(5, UnitMul1, p1(2), RegBeta, PartFull, XE6I, PartFull),
      op_mul(6, UnitMul0, p0(3), RegRho, PartFull, XEQ, PartFull),
      op_mul(6, UnitMul1, p1(3), RegBeta, PartFull, XE6Q, PartFull),
      op_mul(7, UnitMul0, p0(4), RegRho, PartFull, XLI, PartFull),
      op_mul(7, UnitMul1, p1(4), RegBeta, PartFull, XL6I, PartFull),
      op_mul(8, UnitMul0, p0(5), RegRho, PartFull, XLQ, PartFull),
      op_mul(8, UnitMul1, p1(5), RegBeta, PartFull, XL6Q, PartFull),
      op_alu(6, AluCombine, YPI, p0(0), p1(0), XPI, CondCombine, ClampS16),
      op_alu(7, AluCombine, YPQ, p0(1), p1(1), XPQ, CondCombine, ClampS16),
      op_alu(8, AluCombine, YEI, p0(2), p1(2), XEI, CondCombine, ClampS16),
      op_alu(9, AluCombine, YEQ, p0(3), p1(3), XEQ, CondCombine, ClampS16),
      op_alu(10, AluCombine, YLI, p0(4), p1(4), XLI, CondCombine, ClampS16),
      op_alu(11, AluCombine, YLQ, p0(5), p1(5), XLQ, CondCombine, ClampS16),

      // Prompt angle
      op_cd(11, CdPhase, AnglePrompt, YPI, YPQ),

      // FLL products and angle
      op_mul(11, UnitMul0, p0(6), RegPrevI, PartFull, YPI, PartFull),
      op_mul(11, UnitMul1, p1(6), RegPrevQ, PartFull, YPQ, PartFull),
      op_mul(12, UnitMul0, p0(7), RegPrevI, PartFull, YPQ, PartFull),
      op_mul(12, UnitMul1, p1(7), RegPrevQ, PartFull, YPI, PartFull),
      op_alu(14, AluAdd, Dot, p0(6), p1(6), RegZero, CondAlways, ClampNone),
      op_alu(15, AluSub, Cross, p0(7), p1(7), RegZero, CondAlways, ClampNone),
      op_cd(19, CdPair, AngleFll, Dot, Cross),

      // Code discriminator operands
      op_mul(13, UnitMul0, p0(0), YEI, PartFull, YEI, PartFull),
      op_mul(13, UnitMul1, p1(0), YEQ, PartFull, YEQ, PartFull),
      op_mul(15, UnitMul0, p0(1), YLI, PartFull, YLI, PartFull),
      op_mul(15, UnitMul1, p1(1), YLQ, PartFull, YLQ, PartFull),
      op_alu(12, AluHalfSub, DVI, XVlI, XVeI, RegZero, CondAlways, ClampNone),
      op_alu(13, AluHalfSub, DVQ, XVlQ, XVeQ, RegZero, CondAlways, ClampNone),
      op_alu(16, AluSub, DLeI, YLI, YEI, RegZero, CondAlways, ClampNone),
      op_alu(17, AluSub, DLeQ, YLQ, YEQ, RegZero, CondAlways, ClampNone),
      op_alu(18, AluSub, T6I, XL6I, XE6I, RegZero, CondAlways, ClampNone),
      op_alu(19, AluSub, T6Q, XL6Q, XE6Q, RegZero, CondAlways, ClampNone),
      op_alu(20, AluSub, DdI, DLeI, DVI, RegZero, CondAlways, ClampNone),
      op_alu(21, AluSub, DdQ, DLeQ, DVQ, RegZero, CondAlways, ClampNone),
      op_alu(22, AluSelect, UI, XPI, YPI, RegZero, CondTm61, ClampNone),
      op_alu(23, AluSelect, UQ, XPQ, YPQ, RegZero, CondTm61, ClampNone),
      op_alu(24, AluCodeSelect, VI, DLeI, DdI, T6I, CondAlways, ClampNone),
      op_alu(25, AluCodeSelect, VQ, DLeQ, DdQ, T6Q, CondAlways, ClampNone),

      // Numerator and denominator
      op_mul(27, UnitMul0, p0(2), UI, PartFull, UI, PartFull),
      op_mul(27, UnitMul1, p1(2), UQ, PartFull, UQ, PartFull),
      op_mul(29, UnitMul0, p0(3), VI, PartFull, UI, PartFull),
      op_mul(29, UnitMul1, p1(3), VQ, PartFull, UQ, PartFull),
      op_alu(26, AluAdd, PowerE, p0(0), p1(0), RegZero, CondAlways, ClampNone),
      op_alu(27, AluAdd, PowerL, p0(1), p1(1), RegZero, CondAlways, ClampNone),
      op_alu(30, AluAdd, DenomU, p0(2), p1(2), RegZero, CondAlways, ClampNone),
      op_alu(31, AluSub, NumerPower, PowerL, PowerE, RegZero, CondAlways, ClampNone),
      op_alu(32, AluAdd, NumerU, p0(3), p1(3), RegZero, CondAlways, ClampNone),
      op_alu(33, AluAdd, DenomPower, PowerL, PowerE, RegZero, CondAlways, ClampNone),
      op_alu(36, AluSelect, Numer, NumerPower, NumerU, RegZero, CondPower, ClampNone),
      op_alu(37, AluSelect, Denom, DenomPower, DenomU, RegZero, CondPower, ClampNone),
      op_cd(41, CdDivide, CodeError, Numer, Denom),

      // Carrier filter
      op_alu(39, AluSelect, PhaseError, AnglePrompt, RegZero, RegZero, CondPhase, ClampNone),
      op_mul(43, UnitMul0, p0(4), PhaseError, PartHigh, KR, PartMantissa),
      op_mul(43, UnitMul1, p1(4), PhaseError, PartLow, KR, PartMantissa),
      op_mul(44, UnitMul0, p0(5), PhaseError, PartHigh, KF, PartMantissa),
      op_mul(44, UnitMul1, p1(5), PhaseError, PartLow, KF, PartMantissa),
      op_mul(45, UnitMul0, p0(6), PhaseError, PartHigh, KP, PartMantissa),
      op_mul(45, UnitMul1, p1(6), PhaseError, PartLow, KP, PartMantissa),
      op_alu(46, AluTerm, TermR, p0(4), p1(4), KR, CondAlways, ClampNone),
      op_alu(47, AluSelect, FreqError, AngleFll, RegZero, RegZero, CondFll, ClampNone),
      op_alu(48, AluTerm, TermF, p0(5), p1(5), KF, CondAlways, ClampNone),
      op_alu(49, AluTerm, CarrStep, p0(6), p1(6), KP, CondAlways, ClampS32),
      op_mul(51, UnitMul0, p0(7), FreqError, PartHigh, KFr, PartMantissa),
      op_mul(51, UnitMul1, p1(7), FreqError, PartLow, KFr, PartMantissa),
      op_mul(52, UnitMul0, p0(0), FreqError, PartHigh, KFf, PartMantissa),
      op_mul(52, UnitMul1, p1(0), FreqError, PartLow, KFf, PartMantissa),
      op_alu(54, AluTerm, TermFr, p0(7), p1(7), KFr, CondAlways, ClampNone),
      op_alu(55, AluTerm, TermFf, p0(0), p1(0), KFf, CondAlways, ClampNone),
      op_alu(58, AluAdd, RateNew, RegRate, TermR, TermFr, CondAlways, ClampS48),
      op_alu(59, AluAdd, CarrSum, RegCarrFreq, TermF, TermFf, CondAlways, ClampNone),
      op_alu(63, AluShiftAdd, CarrFreqNew, CarrSum, RateNew, RegZero, CondAlways, ClampS32),

      // Code filter with carrier aiding
      op_mul(65, UnitMul0, p0(1), CodeError, PartFull, KCi, PartMantissa),
      op_mul(65, UnitMul1, p1(1), CodeError, PartFull, KCp, PartMantissa),
      op_alu(68, AluTerm, TermCi, RegZero, p0(1), KCi, CondAlways, ClampNone),
      op_alu(67, AluSub, CarrDelta, CarrFreqNew, RegCarrFreq, RegZero, CondAlways, ClampNone),
      op_alu(69, AluTerm, TermCp, RegZero, p1(1), KCp, CondAlways, ClampNone),
      op_mul(73, UnitMul0, p0(2), CarrDelta, PartHigh, RegAidLow, PartFull),
      op_mul(73, UnitMul1, p1(2), CarrDelta, PartLow, RegAidHigh, PartFull),
      op_mul(74, UnitMul0, p0(3), CarrDelta, PartHigh, RegAidHigh, PartFull),
      op_mul(74, UnitMul1, p1(3), CarrDelta, PartLow, RegAidLow, PartFull),
      op_alu(92, AluAid, AidLowPart, p0(2), p1(2), p1(3), CondAlways, ClampNone),
      op_alu(98, AluAdd, Aid, p0(3), AidLowPart, RegZero, CondAlways, ClampNone),
      op_alu(102, AluSub, CodeSum, RegCodeFreq, RegProp, Aid, CondAlways, ClampNone),
      op_alu(106, AluAdd, CodeFreqNew, CodeSum, TermCi, TermCp, CondAlways, ClampU32),

      // Write back the loop state and post the result
      op_retire(RetireCycle)
  };
  // verilog_format: on

  // Fold the program into one micro-instruction per phase
  function automatic instr_t [FrameCycles-1:0] fold_program();
    instr_t [FrameCycles-1:0] rom;
    int phase;
    logic [StageWidth-1:0] stage;
    rom = '0;
    for (int i = 0; i < NumOps; i++) begin
      phase = int'(Program[i].cycle) % FrameCycles;
      stage = StageWidth'(int'(Program[i].cycle) / FrameCycles);
      unique case (Program[i].unit)
        UnitMul0, UnitMul1: begin
          rom[phase].mul[Program[i].unit==UnitMul1] = '{
              valid: 1'b1,
              stage: stage,
              dst: Program[i].dst,
              a: Program[i].a,
              a_part: Program[i].a_part,
              b: Program[i].b,
              b_part: Program[i].b_part
          };
        end
        UnitAlu: begin
          rom[phase].alu = '{
              valid: 1'b1,
              stage: stage,
              op: Program[i].alu_op,
              cond: Program[i].cond,
              clamp: Program[i].clamp,
              dst: Program[i].dst,
              a: Program[i].a,
              b: Program[i].b,
              c: Program[i].c
          };
        end
        UnitCd: begin
          rom[phase].cd = '{
              valid: 1'b1,
              stage: stage,
              op: Program[i].cd_op,
              dst: Program[i].dst,
              a: Program[i].a,
              b: Program[i].b
          };
        end
        default: begin
          rom[phase].retire = '{valid: 1'b1, stage: stage};
        end
      endcase
    end
    return rom;
  endfunction

  // First cycle a loaded register can be read
  function automatic int load_ready(input reg_addr_t addr);
    if (addr < RegRailBase) begin
      return 0;
    end
    if (addr < RegRho) begin
      return RailsReady;
    end
    if (addr < RegRate) begin
      return ScalarsReady;
    end
    if (addr < RegCoefBase) begin
      return StateReady;
    end
    return CoefReady + int'(addr) - int'(RegCoefBase);
  endfunction

  // Latency of the unit that runs an op
  function automatic int latency(input unit_e unit, input cd_op_e cd_op);
    unique case (unit)
      UnitMul0, UnitMul1: return MulLatency;
      UnitAlu:            return AluLatency;
      UnitCd:             return (cd_op == CdDivide) ? DivLatency : CordicLatency;
      default:            return 0;
    endcase
  endfunction

  // Check that a source holds its value when the op at a cycle reads it
  // The value read is the one from the last op issued earlier that writes the register, and that
  // op must have finished. A register that no earlier op writes must be a loaded one.
  function automatic int read_faults(input reg_addr_t addr, input int cycle);
    int last;
    last = -1;
    for (int j = 0; j < NumOps; j++) begin
      if (Program[j].unit != UnitRetire && Program[j].dst == addr && int'(Program[j].cycle) < cycle
          && (last < 0 || Program[j].cycle > Program[last].cycle)) begin
        last = j;
      end
    end
    if (last < 0) begin
      return (addr >= RegProd0Base || load_ready(addr) > cycle) ? 1 : 0;
    end
    return (int'(Program[last].cycle) + latency(
        Program[last].unit, Program[last].cd_op
    ) > cycle) ? 1 : 0;
  endfunction

  // Count unready sources of the program
  function automatic int source_faults();
    int faults;
    faults = 0;
    for (int i = 0; i < NumOps; i++) begin
      unique case (Program[i].unit)
        UnitMul0, UnitMul1, UnitCd: begin
          faults += read_faults(Program[i].a, int'(Program[i].cycle));
          faults += read_faults(Program[i].b, int'(Program[i].cycle));
        end
        UnitAlu: begin
          faults += read_faults(Program[i].a, int'(Program[i].cycle));
          faults += read_faults(Program[i].b, int'(Program[i].cycle));
          faults += read_faults(Program[i].c, int'(Program[i].cycle));
        end
        default: begin
          for (int k = 0; k < NumRetired; k++) begin
            faults += read_faults(Retired[k], int'(Program[i].cycle));
          end
        end
      endcase
    end
    return faults;
  endfunction

  // Count slots claimed twice, ops in the load phase and ops that end after retirement
  function automatic int slot_faults();
    int faults;
    int phase;
    logic [4:0][FrameCycles-1:0] used;
    faults = 0;
    used   = '0;
    for (int i = 0; i < NumOps; i++) begin
      phase = int'(Program[i].cycle) % FrameCycles;
      if (used[Program[i].unit][phase]) begin
        faults++;
      end
      used[Program[i].unit][phase] = 1'b1;
      if (phase == 0 || int'(Program[i].cycle) + latency(
              Program[i].unit, Program[i].cd_op
          ) > RetireCycle) begin
        faults++;
      end
    end
    if (int'(RetireCycle) >= NumStages * FrameCycles) begin
      faults++;
    end
    return faults;
  endfunction

  // Turn the folded program into one column of phase bits per instruction bit
  localparam int InstrWidth = $bits(instr_t);

  function automatic logic [InstrWidth-1:0][FrameCycles-1:0] rom_columns(
      input instr_t [FrameCycles-1:0] rom);
    logic [InstrWidth-1:0][FrameCycles-1:0] columns;
    for (int phase = 0; phase < FrameCycles; phase++) begin
      for (int i = 0; i < InstrWidth; i++) begin
        columns[i][phase] = rom[phase][i];
      end
    end
    return columns;
  endfunction

  localparam instr_t [FrameCycles-1:0] Rom = fold_program();
  localparam logic [InstrWidth-1:0][FrameCycles-1:0] RomColumns = rom_columns(Rom);
  localparam int SlotFaults = slot_faults();

endpackage
