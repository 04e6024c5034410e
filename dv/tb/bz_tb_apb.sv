`include "bz_defs.vh"

module bz_tb_apb (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [`BZ_APB_ADDR_W-1:0] paddr,
    output logic [              31:0] pwdata,
    input  logic [              31:0] prdata,
    input  logic                      pready,
    input  logic                      pslverr
);

  import bz_tb_cfg_pkg::*;

  int timeout = 1000;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // completion sampled at the rising edge like any flip-flop
  logic        done_seen;
  logic [31:0] data_seen;
  logic        err_seen;
  always @(posedge clk) begin
    done_seen <= psel && penable && pready;
    data_seen <= prdata;
    err_seen  <= pslverr;
  end

  // Inputs change only at falling edges. A transfer that ends at a falling edge
  // hands the bus to the next one in the same time step, so back-to-back
  // transfers keep PSEL high.
  time released = -1;

  task automatic access(input bit write, input logic [`BZ_APB_ADDR_W-1:0] addr,
                        input logic [31:0] wdata, output logic [31:0] rdata, output bit err,
                        output bit ok);
    int waited;
    ok = 1;
    if ($time != released) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    @(negedge clk);
    while (!done_seen) begin
      waited++;
      if (waited > timeout) begin
        tb_error($sformatf("APB: no PREADY for address %h in %0d cycles", addr, timeout));
        ok = 0;
        break;
      end
      @(negedge clk);
    end
    rdata    = data_seen;
    err      = err_seen;
    psel     = 1'b0;
    penable  = 1'b0;
    released = $time;
  endtask

  task automatic write(input logic [`BZ_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       output bit err, output bit ok);
    logic [31:0] unused;
    access(1'b1, addr, data, unused, err, ok);
  endtask

  task automatic read(input logic [`BZ_APB_ADDR_W-1:0] addr, output logic [31:0] data,
                      output bit err, output bit ok);
    access(1'b0, addr, 32'h0, data, err, ok);
  endtask

endmodule
