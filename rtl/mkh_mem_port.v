// Memory port: AXI4 master with per-line ordering.
module mkh_mem_port #(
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
    s_mrd_valid,
    s_mrd_trk,
    s_mrd_line,
    s_mreq_valid,
    s_mreq_ready,
    s_mreq_write,
    s_mreq_partial,
    s_mreq_trk,
    s_mreq_line,
    mrd_done_valid,
    mrd_done_trk,
    mrd_done_err,
    mwr_done_valid,
    mwr_done_trk,
    mwr_done_err,
    m_rdat_valid,
    m_rdat_ready,
    m_rdat_trk,
    m_rdat_beat,
    m_rdat_data,
    m_wrd_valid,
    m_wrd_ready,
    m_wrd_trk,
    m_wrd_beat,
    m_wrd_partial,
    s_wdat_valid,
    s_wdat_ready,
    s_wdat_data,
    s_wdat_strb,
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
    merr_valid,
    merr_write,
    merr_resp,
    merr_line
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;

  // D3 reads, always accepted
  input wire s_mrd_valid;
  input wire [TRK_W-1:0] s_mrd_trk;
  input wire [LINE_W-1:0] s_mrd_line;

  // tracker requests, accepted when held in order
  input wire s_mreq_valid;
  output wire s_mreq_ready;
  input wire s_mreq_write;
  input wire s_mreq_partial;
  input wire [TRK_W-1:0] s_mreq_trk;
  input wire [LINE_W-1:0] s_mreq_line;

  // completions
  output wire mrd_done_valid;
  output wire [TRK_W-1:0] mrd_done_trk;
  output wire mrd_done_err;
  output wire mwr_done_valid;
  output wire [TRK_W-1:0] mwr_done_trk;
  output wire mwr_done_err;

  // read data into the data buffer
  output wire m_rdat_valid;
  input wire m_rdat_ready;
  output wire [TRK_W-1:0] m_rdat_trk;
  output wire m_rdat_beat;
  output wire [DATA_W-1:0] m_rdat_data;

  // write data from the data buffer
  output wire m_wrd_valid;
  input wire m_wrd_ready;
  output wire [TRK_W-1:0] m_wrd_trk;
  output wire m_wrd_beat;
  output wire m_wrd_partial;
  input wire s_wdat_valid;
  output wire s_wdat_ready;
  input wire [DATA_W-1:0] s_wdat_data;
  input wire [BE_W-1:0] s_wdat_strb;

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

  // error log
  output wire merr_valid;
  output wire merr_write;
  output wire [2-1:0] merr_resp;
  output wire [LINE_W-1:0] merr_line;

endmodule
