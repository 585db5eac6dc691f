`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_apb
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
(
    input  logic                  i_clk,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [          31:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [          31:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  localparam int MAX_WAIT = 20000;

  bit busy;
  int accesses;
  int errors;
  int max_wait_seen;
  int last_wait;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // ACCESS STARTING IN THE CURRENT CYCLE
  // The caller must be woken by a core edge; the setup phase is driven into the cycle that starts.
  task automatic access_here(input bit write, input logic [APB_ADDR_W-1:0] addr,
                             input logic [31:0] wdata, input logic [3:0] strb,
                             output logic [31:0] rdata, output bit err);
    int waits;
    /*verilator no_inline_task*/
    busy = 1;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? wdata : $urandom();
    o_pstrb <= write ? strb : 4'h0;
    o_pprot <= 3'($urandom());
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge i_clk);
      waits++;
      if (waits > MAX_WAIT) tb_fail($sformatf("APB access to 0x%05h got no PREADY", addr));
    end while (i_pready !== 1'b1);
    rdata = i_prdata;
    err   = (i_pslverr === 1'b1);
    if (i_pslverr === 1'bx) tb_fail($sformatf("APB PSLVERR unknown at 0x%05h", addr));
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    last_wait = waits - 1;
    if (last_wait > max_wait_seen) max_wait_seen = last_wait;
    accesses++;
    if (err) errors++;
    busy = 0;
    if (verbose > 1)
      tb_note($sformatf(
              "apb %s 0x%05h %08h err %0d waits %0d",
              write ? "w" : "r",
              addr,
              write ? wdata : rdata,
              err,
              last_wait
              ));
  endtask

  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, input logic [3:0] strb,
                         output logic [31:0] rdata, output bit err);
    /*verilator no_inline_task*/
    @(posedge i_clk);
    while (busy) @(posedge i_clk);
    access_here(write, addr, wdata, strb, rdata, err);
  endtask

  // SHORT FORMS
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    /*verilator no_inline_task*/
    access (1'b1, addr, data, 4'hF, rdata, err);
    if (err) tb_fail($sformatf("APB write 0x%05h = %08h ended with PSLVERR", addr, data));
  endtask

  task automatic write_err(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    /*verilator no_inline_task*/
    access (1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    /*verilator no_inline_task*/
    access (1'b0, addr, '0, 4'h0, data, err);
    if (err) tb_fail($sformatf("APB read 0x%05h ended with PSLVERR", addr));
    if ($isunknown(data))
      tb_fail($sformatf("APB read 0x%05h returned unknown bits %h", addr, data));
  endtask

  task automatic read_err(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output bit err);
    /*verilator no_inline_task*/
    access (1'b0, addr, '0, 4'h0, data, err);
  endtask

endmodule
