// Top-level bench shell around the synthesized netlist, whose parameters are built in
module mdl_gate_dut
  import mdl_pkg::*;
#(
    parameter int unsigned NUM_SETS         = NUM_SETS_DEF,
    parameter int unsigned MSHR_ENTRIES     = MSHR_ENTRIES_DEF,
    parameter int unsigned RQ_ENTRIES       = RQ_ENTRIES_DEF,
    parameter int unsigned PFQ_ENTRIES      = PFQ_ENTRIES_DEF,
    parameter int unsigned PF_DELTA_ENTRIES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Load ports
    input  logic     [NUM_LD_PORTS-1:0] ld_req_valid_i,
    output logic     [NUM_LD_PORTS-1:0] ld_req_ready_o,
    input  ld_req_t  [NUM_LD_PORTS-1:0] ld_req_i,
    output logic     [NUM_LD_PORTS-1:0] ld_resp_valid_o,
    output ld_resp_t [NUM_LD_PORTS-1:0] ld_resp_o,

    // TLB ports
    output logic      [NUM_LD_PORTS-1:0] tlb_req_valid_o,
    output tlb_req_t  [NUM_LD_PORTS-1:0] tlb_req_o,
    input  tlb_resp_t [NUM_LD_PORTS-1:0] tlb_resp_i,

    // Store ports
    input  logic     [NUM_ST_PORTS-1:0] st_req_valid_i,
    output logic     [NUM_ST_PORTS-1:0] st_req_ready_o,
    input  st_req_t  [NUM_ST_PORTS-1:0] st_req_i,
    output logic     [NUM_ST_PORTS-1:0] st_resp_valid_o,
    output st_resp_t [NUM_ST_PORTS-1:0] st_resp_o,

    // Line release
    output logic  rel_valid_o,
    output line_t rel_line_o,

    // Request channel
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    input  logic      req_credit_i,

    // Response channel
    input  logic      rsp_valid_i,
    output logic      rsp_ready_o,
    input  rsp_flit_t rsp_i,

    // Snoop channel
    input  logic      snp_valid_i,
    output logic      snp_ready_o,
    input  snp_flit_t snp_i,
    output logic      snp_credit_o,

    // Snoop response channel
    output logic       srsp_valid_o,
    input  logic       srsp_ready_i,
    output srsp_flit_t srsp_o,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  initial begin
    $display(
        "netlist bench shell: sets %0d, MSHR entries %0d, retry queue %0d, prefetch queue %0d, delta table %0d",
        NUM_SETS, MSHR_ENTRIES, RQ_ENTRIES, PFQ_ENTRIES, PF_DELTA_ENTRIES);
  end

  mdl_l1d u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ld_req_valid_i (ld_req_valid_i),
      .ld_req_ready_o (ld_req_ready_o),
      .ld_req_i       (ld_req_i),
      .ld_resp_valid_o(ld_resp_valid_o),
      .ld_resp_o      (ld_resp_o),
      .tlb_req_valid_o(tlb_req_valid_o),
      .tlb_req_o      (tlb_req_o),
      .tlb_resp_i     (tlb_resp_i),
      .st_req_valid_i (st_req_valid_i),
      .st_req_ready_o (st_req_ready_o),
      .st_req_i       (st_req_i),
      .st_resp_valid_o(st_resp_valid_o),
      .st_resp_o      (st_resp_o),
      .rel_valid_o    (rel_valid_o),
      .rel_line_o     (rel_line_o),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .req_credit_i   (req_credit_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_ready_o    (rsp_ready_o),
      .rsp_i          (rsp_i),
      .snp_valid_i    (snp_valid_i),
      .snp_ready_o    (snp_ready_o),
      .snp_i          (snp_i),
      .snp_credit_o   (snp_credit_o),
      .srsp_valid_o   (srsp_valid_o),
      .srsp_ready_i   (srsp_ready_i),
      .srsp_o         (srsp_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

endmodule
