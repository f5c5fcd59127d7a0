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

    // Code memory read port, one engine at a time
    output logic                             code_rd_valid,
    output logic [  cg_pkg::EngineWidth-1:0] code_rd_engine,
    output logic [    cg_pkg::SlotWidth-1:0] code_rd_slot,
    output logic [cg_pkg::CodeWordWidth-1:0] code_rd_word,
    output logic                             code_rd_multiple,
    input  logic                             code_rd_ready,
    input  logic                             code_rsp_valid,
    input  logic [                     31:0] code_rsp_data,

    // Interrupt and record
    output logic         done_evt,
    output logic         record_valid,
    input  logic         record_ready,
    output logic [511:0] record_data
);

  localparam int NumEngines = cg_pkg::NumEngines;

  typedef cg_pkg::cg_reg_req_t reg_req_t;
  typedef cg_pkg::cg_reg_rsp_t reg_rsp_t;
  typedef cg_pkg::cg_acq_rd_req_t acq_req_t;
  typedef cg_pkg::cg_acq_rd_rsp_t acq_rsp_t;

  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  cg_pkg::cg_fe_tap_t tap;
  acq_req_t [NumEngines-1:0] code_req;
  acq_rsp_t [NumEngines-1:0] code_rsp;
  logic [NumEngines-1:0] code_req_valid;
  logic [cg_pkg::EngineWidth-1:0] code_rd_engine_q;

  // Pack the bus and tap
  always_comb begin
    reg_req       = '0;
    reg_req.valid = reg_valid;
    reg_req.write = reg_write;
    reg_req.addr  = reg_addr;
    reg_req.wdata = reg_wdata;
    tap           = '0;
    tap.valid     = tap_valid;
    tap.index     = tap_index;
    tap.i         = tap_i;
    tap.q         = tap_q;
  end

  assign reg_ready = reg_rsp.ready;
  assign reg_error = reg_rsp.error;
  assign reg_rdata = reg_rsp.rdata;

  // Merge the per-engine read ports for the C++ responder
  // A read on two engines in one cycle is flagged, because the responder answers one.
  always_comb begin
    code_rd_valid  = 1'b0;
    code_rd_engine = '0;
    code_rd_slot   = '0;
    code_rd_word   = '0;
    for (int e = 0; e < NumEngines; e++) begin
      code_req_valid[e] = code_req[e].valid;
      if (code_req[e].valid && !code_rd_valid) begin
        code_rd_valid  = 1'b1;
        code_rd_engine = cg_pkg::EngineWidth'(e);
        code_rd_slot   = code_req[e].slot;
        code_rd_word   = code_req[e].word;
      end
    end
    code_rd_multiple = $countones(code_req_valid) > 1;
  end

  // Answer only the engine that was read
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      code_rsp[e]       = '0;
      code_rsp[e].ready = code_rd_ready && (code_rd_engine == cg_pkg::EngineWidth'(e));
      code_rsp[e].valid = code_rsp_valid && (code_rd_engine_q == cg_pkg::EngineWidth'(e));
      code_rsp[e].data  = code_rsp_data;
    end
  end

  // Keep the engine of the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_rd_engine_q <= '0;
    end else if (code_rd_valid && code_rd_ready) begin
      code_rd_engine_q <= code_rd_engine;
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
      .code_req_o    (code_req),
      .code_rsp_i    (code_rsp),
      .done_evt_o    (done_evt),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o      (record_data)
  );

endmodule
