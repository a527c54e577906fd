`timescale 1ns / 1ps

module tb_home #(
    parameter NUM_CA = 64,
    parameter NUM_IO = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD = 48
);
  `include "mkh_defs.vh"
  `include "tb_dpi.svh"
  `include "tb_types.svh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst;
  always #1.25 clk = ~clk;

  longint now;  // cycle of the current clock edge
  longint reset_end;  // cycle 0 of the last reset
  bit in_reset;
  int errors;
  string test_name;

  // DUT PORTS
  logic [SLICE_W-1:0] slice_id;
  logic s_req_valid;
  logic [REQ_FLIT_W-1:0] s_req_flit;
  wire s_req_credit;
  wire m_snp_valid;
  wire [SNP_FLIT_W-1:0] m_snp_flit;
  logic m_snp_credit;
  logic s_rsp_valid;
  logic [RSPI_FLIT_W-1:0] s_rsp_flit;
  wire s_rsp_credit;
  wire m_rsp_valid;
  wire [RSPO_FLIT_W-1:0] m_rsp_flit;
  logic m_rsp_credit;
  logic s_dat_valid;
  logic [DATI_FLIT_W-1:0] s_dat_flit;
  wire s_dat_credit;
  wire m_dat_valid;
  wire [DATO_FLIT_W-1:0] m_dat_flit;
  logic m_dat_credit;

  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [DATA_W-1:0] m_axi_wdata;
  wire [BE_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [AXI_ID_W-1:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [AXI_ID_W-1:0] m_axi_rid;
  wire [DATA_W-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_rvalid;
  wire m_axi_rready;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  wire [APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // DESIGN UNDER TEST
  // A netlist is built at one parameter set and takes none, so the testbench
  // parameters must match the set it was synthesized at.
`ifdef GATE_LEVEL
  mkh_home dut (
`else
  mkh_home #(
      .NUM_CA(NUM_CA),
      .NUM_IO(NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK(NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD(MAX_RD)
  ) dut (
`endif
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_req_valid(s_req_valid),
      .s_req_flit(s_req_flit),
      .s_req_credit(s_req_credit),
      .m_snp_valid(m_snp_valid),
      .m_snp_flit(m_snp_flit),
      .m_snp_credit(m_snp_credit),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit(s_rsp_flit),
      .s_rsp_credit(s_rsp_credit),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_credit(m_rsp_credit),
      .s_dat_valid(s_dat_valid),
      .s_dat_flit(s_dat_flit),
      .s_dat_credit(s_dat_credit),
      .m_dat_valid(m_dat_valid),
      .m_dat_flit(m_dat_flit),
      .m_dat_credit(m_dat_credit),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  // MEMORY
  tb_axi_mem #(
      .ID_W(AXI_ID_W),
      .NUM_IDS(NUM_TRK),
      .MAX_RD(MAX_RD)
  ) memory (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  `include "tb_mesh.svh"
  `include "tb_agents.svh"
  `include "tb_agents_amo.svh"
  `include "tb_apb.svh"
  `include "tb_checks.svh"
  `include "tb_cover.svh"
  `include "tb_coarse_check.svh"
  `include "tb_tests_amo.svh"
  `include "tb_tests_amo2.svh"
  `include "tb_tests_amo3.svh"
  `include "tb_tests_amo4.svh"
  `include "tb_tests_amo_fill_err.svh"
  `include "tb_tests_amo_err_slot.svh"
  `include "tb_tests_ras.svh"
  `include "tb_tests_ras2.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_bounds.svh"
  `include "tb_tests_amo_stream.svh"
  `include "tb_tests_setq.svh"
  `include "tb_tests_stash.svh"
  `include "tb_tests_stash_mut.svh"
  `include "tb_tests_wp_order.svh"
  `include "tb_tests_capacity.svh"
  `include "tb_tests_coarse.svh"
  `include "tb_tests_coarse_model.svh"
  `include "tb_tests.svh"

  // CYCLE LOOP
  always @(posedge clk) begin
    now = now + 1;
    if (rst) begin
      in_reset = 1'b1;
      mesh_reset();
      agents_reset();
    end else begin
      // Cycle 0 starts at the first edge that samples rst low, which is this one.
      if (in_reset) reset_end = now;
      in_reset = 1'b0;
      mesh_sample();
      mesh_deliver();
      agents_step();
      mesh_drive();
    end
  end

endmodule
