`include "tb_regs.svh"

// APB DRIVER
int apb_accesses;
int apb_other_waits;  // accesses without exactly one wait state
int apb_early_errors;  // cycles with PSLVERR high while PREADY is low

function automatic void apb_idle();
  s_apb_psel = 1'b0;
  s_apb_penable = 1'b0;
  s_apb_pwrite = 1'b0;
  s_apb_paddr = '0;
  s_apb_pwdata = '0;
endfunction

// The setup phase starts at the next falling edge, so a call right after the edge that ends
// reset puts the setup phase in cycle 0.
task automatic apb_access(input bit write, input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] wdata,
                          output bit [APB_DATA_W-1:0] rdata, output bit slverr);
  /*verilator no_inline_task*/
  int waits;
  s_apb_psel = 1'b1;
  s_apb_penable = 1'b0;
  s_apb_pwrite = write;
  s_apb_paddr = addr;
  s_apb_pwdata = wdata;
  @(negedge clk);
  s_apb_penable = 1'b1;
  waits = 0;
  @(posedge clk);
  while (s_apb_pready !== 1'b1 && waits < 16) begin
    if (s_apb_pslverr === 1'b1) apb_early_errors++;
    waits++;
    @(posedge clk);
  end
  if (waits != 1) apb_other_waits++;
  rdata = s_apb_prdata;
  slverr = s_apb_pslverr;
  if (write && rdata !== '0) fail($sformatf("APB write of %h: PRDATA is %h, expected 0", addr, rdata));
  if (!write && slverr === 1'b1 && rdata !== '0)
    fail($sformatf("APB read of %h with PSLVERR: PRDATA is %h, expected 0", addr, rdata));
  if (waits > 1) fail($sformatf("APB access to %h took %0d wait states, at most 1 allowed", addr, waits));
  @(negedge clk);
  apb_idle();
  apb_accesses++;
endtask

task automatic apb_check_unmapped(input bit write, input bit [APB_ADDR_W-1:0] addr);
  bit [APB_DATA_W-1:0] rdata;
  bit slverr;
  apb_access(write, addr, $urandom(), rdata, slverr);
  if (slverr !== 1'b1) fail($sformatf("APB %s of unmapped %h ended without PSLVERR", write ? "write" : "read", addr));
  if (rdata !== '0) fail($sformatf("APB %s of unmapped %h returned %h, expected zero", write ? "write" : "read", addr,
                                   rdata));
endtask

// MAPPED ACCESSES
task automatic apb_read(input bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] rdata);
  /*verilator no_inline_task*/
  bit slverr;
  apb_access(1'b0, addr, '0, rdata, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB read of register %h ended with PSLVERR", addr));
endtask

task automatic apb_write(input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] wdata);
  /*verilator no_inline_task*/
  bit [APB_DATA_W-1:0] rdata;
  bit slverr;
  apb_access(1'b1, addr, wdata, rdata, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB write of register %h ended with PSLVERR", addr));
  if (rdata !== '0) fail($sformatf("APB write of register %h returned read data %h", addr, rdata));
endtask

task automatic apb_expect(input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] expected, input string label,
                          input bit [APB_DATA_W-1:0] mask = '1);
  /*verilator no_inline_task*/
  bit [APB_DATA_W-1:0] rdata;
  apb_read(addr, rdata);
  if ((rdata & mask) !== (expected & mask))
    fail($sformatf("%s: register %h reads %h, expected %h under mask %h", label, addr, rdata, expected, mask));
endtask

function automatic bit [APB_DATA_W-1:0] field(bit [31:0] value, bit [31:0] mask, bit [31:0] shift);
  return (value << shift) & mask;
endfunction

function automatic bit [31:0] get_field(bit [APB_DATA_W-1:0] value, bit [31:0] mask, bit [31:0] shift);
  return (value & mask) >> shift;
endfunction

// read-modify-write of one field
task automatic apb_set_field(input bit [APB_ADDR_W-1:0] addr, input bit [31:0] mask, input bit [31:0] shift,
                             input bit [31:0] value);
  bit [APB_DATA_W-1:0] rdata;
  apb_read(addr, rdata);
  apb_write(addr, (rdata & ~mask) | field(value, mask, shift));
endtask
