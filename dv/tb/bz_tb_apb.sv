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

  task automatic access(input bit write, input logic [`BZ_APB_ADDR_W-1:0] addr,
                        input logic [31:0] wdata, output logic [31:0] rdata, output bit err,
                        output bit ok);
    int waited;
    ok = 1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!pready) begin
      waited++;
      if (waited > timeout) begin
        tb_error($sformatf("APB: no PREADY for address %h in %0d cycles", addr, timeout));
        ok = 0;
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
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
