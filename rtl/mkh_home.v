// Manukau-HN directory home node slice.
module mkh_home #(
    parameter NUM_CA = 64,
    parameter NUM_IO = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD = 48
) (
    clk,
    rst,
    slice_id,
    s_req_valid,
    s_req_flit,
    s_req_credit,
    m_snp_valid,
    m_snp_flit,
    m_snp_credit,
    s_rsp_valid,
    s_rsp_flit,
    s_rsp_credit,
    m_rsp_valid,
    m_rsp_flit,
    m_rsp_credit,
    s_dat_valid,
    s_dat_flit,
    s_dat_credit,
    m_dat_valid,
    m_dat_flit,
    m_dat_credit,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;

  // mesh request in
  input wire s_req_valid;
  input wire [REQ_FLIT_W-1:0] s_req_flit;
  output wire s_req_credit;

  // mesh snoop out
  output wire m_snp_valid;
  output wire [SNP_FLIT_W-1:0] m_snp_flit;
  input wire m_snp_credit;

  // mesh response in
  input wire s_rsp_valid;
  input wire [RSPI_FLIT_W-1:0] s_rsp_flit;
  output wire s_rsp_credit;

  // mesh response out
  output wire m_rsp_valid;
  output wire [RSPO_FLIT_W-1:0] m_rsp_flit;
  input wire m_rsp_credit;

  // mesh data in
  input wire s_dat_valid;
  input wire [DATI_FLIT_W-1:0] s_dat_flit;
  output wire s_dat_credit;

  // mesh data out
  output wire m_dat_valid;
  output wire [DATO_FLIT_W-1:0] m_dat_flit;
  input wire m_dat_credit;

  // AXI4 master
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [8-1:0] m_axi_awlen;
  output wire [3-1:0] m_axi_awsize;
  output wire [2-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [BE_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [2-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [8-1:0] m_axi_arlen;
  output wire [3-1:0] m_axi_arsize;
  output wire [2-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [2-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // APB slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // interrupt
  output wire irq;

endmodule
