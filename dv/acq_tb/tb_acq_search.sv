// Acquisition engine search wrapper

module tb_acq_search (
    input logic clk,
    input logic rst_n,

    // Register block
    input  logic                             reg_valid,
    input  logic                             reg_write,
    input  logic [cg_pkg::HostAddrWidth-1:0] reg_addr,
    input  logic [cg_pkg::HostDataWidth-1:0] reg_wdata,
    output logic                             reg_ready,
    output logic                             reg_error,
    output logic [cg_pkg::HostDataWidth-1:0] reg_rdata,

    // Acquisition tap
    input logic                                  tap_valid,
    input logic        [cg_pkg::SampleWidth-1:0] tap_index,
    input logic signed [ cg_pkg::FeWordBits-1:0] tap_i,
    input logic signed [ cg_pkg::FeWordBits-1:0] tap_q,

    // Code memory read port
    output logic                             code_rd_valid,
    output logic [  cg_pkg::EngineWidth-1:0] code_rd_engine,
    output logic [    cg_pkg::SlotWidth-1:0] code_rd_slot,
    output logic [cg_pkg::CodeWordWidth-1:0] code_rd_word,
    input  logic                             code_rd_ready,
    input  logic                             code_rsp_valid,
    input  logic [                     31:0] code_rsp_data,

    // Interrupt and record fields
    output logic done_evt,
    output logic record_valid,
    input logic record_ready,
    output logic [5:0] record_channel,
    output logic [3:0] record_period,
    output logic [3:0] record_coherent,
    output logic [4:0] record_blocks,
    output logic [63:0] record_date,
    output logic [31:0] record_doppler,
    output logic [cg_acq_pkg::CfarWidth-1:0] record_cfar,
    output logic [cg_acq_pkg::Peaks-1:0] record_peak_valid,
    output logic [cg_acq_pkg::Peaks-1:0] record_peak_detected,
    output logic [cg_acq_pkg::Peaks-1:0][cg_acq_pkg::CellValueWidth-1:0] record_peak_value,
    output logic [cg_acq_pkg::Peaks-1:0][cg_acq_pkg::CellPhaseWidth-1:0] record_peak_phase,
    output logic [cg_acq_pkg::Peaks-1:0][cg_acq_pkg::CellBinWidth-1:0] record_peak_bin,
    output logic [cg_acq_pkg::NoiseWidth-1:0] record_noise,
    output logic [cg_acq_pkg::ExponentWidth-1:0] record_exponent
);

  typedef cg_pkg::cg_reg_req_t reg_req_t;
  typedef cg_pkg::cg_reg_rsp_t reg_rsp_t;
  typedef cg_pkg::cg_acq_rd_req_t acq_req_t;
  typedef cg_pkg::cg_acq_rd_rsp_t acq_rsp_t;

  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  cg_pkg::cg_fe_tap_t tap;
  cg_pkg::cg_strobe_t strobe;
  acq_req_t code_req;
  acq_rsp_t code_rsp;
  cg_acq_pkg::record_t record;

  // Pack the bus, tap and code answer
  always_comb begin
    reg_req        = '0;
    reg_req.valid  = reg_valid;
    reg_req.write  = reg_write;
    reg_req.addr   = reg_addr;
    reg_req.wdata  = reg_wdata;
    tap            = '0;
    tap.valid      = tap_valid;
    tap.index      = tap_index;
    tap.i          = tap_i;
    tap.q          = tap_q;
    strobe         = '0;
    strobe.valid   = tap_valid;
    strobe.index   = tap_index;
    code_rsp       = '0;
    code_rsp.ready = code_rd_ready;
    code_rsp.valid = code_rsp_valid;
    code_rsp.data  = code_rsp_data;
  end

  assign reg_ready     = reg_rsp.ready;
  assign reg_error     = reg_rsp.error;
  assign reg_rdata     = reg_rsp.rdata;
  assign code_rd_valid = code_req.valid;
  assign code_rd_slot  = code_req.slot;
  assign code_rd_word  = code_req.word;

  // Unpack the record for the C++ side
  always_comb begin
    record_channel       = record.channel;
    record_period        = record.period;
    record_coherent      = record.coherent;
    record_blocks        = record.blocks;
    record_date          = record.date;
    record_doppler       = record.doppler;
    record_cfar          = record.cfar;
    record_peak_valid    = record.result.valid;
    record_peak_detected = record.result.detected;
    record_noise         = record.result.noise;
    record_exponent      = record.result.exponent;
    for (int p = 0; p < cg_acq_pkg::Peaks; p++) begin
      record_peak_value[p] = record.result.peak[p].value;
      record_peak_phase[p] = record.result.peak[p].phase;
      record_peak_bin[p]   = record.result.peak[p].bin;
    end
  end

  cg_acq #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .acq_req_t(acq_req_t),
      .acq_rsp_t(acq_rsp_t)
  ) u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .tap_i         (tap),
      .strobe_i      (strobe),
      .rd_req_o      (code_req),
      .rd_engine_o   (code_rd_engine),
      .rd_rsp_i      (code_rsp),
      .done_evt_o    (done_evt),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o      (record)
  );

endmodule
