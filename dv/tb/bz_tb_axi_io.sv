`include "bz_defs.vh"

module bz_tb_axi_io (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [`BZ_IOID_W-1:0] awid,
    output logic [  `BZ_PA_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [`BZ_DATA_W-1:0] wdata,
    output logic [`BZ_STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [`BZ_IOID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,
    output logic [`BZ_IOID_W-1:0] arid,
    output logic [  `BZ_PA_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arvalid,
    input  logic                  arready,
    input  logic [`BZ_IOID_W-1:0] rid,
    input  logic [`BZ_DATA_W-1:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rlast,
    input  logic                  rvalid,
    output logic                  rready
);

  import bz_tb_cfg_pkg::*;

  int timeout = 5000;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = '0;
    awburst = '0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = '0;
    arburst = '0;
  end

  // wait for a handshake, 0 on time-out
  task automatic wait_ready(input int channel, input string what, output bit ok);
    int waited;
    waited = 0;
    ok = 1;
    @(posedge clk);
    while (!(channel == 0 ? awready : channel == 1 ? wready : arready)) begin
      waited++;
      if (waited > timeout) begin
        tb_error($sformatf("I/O port: %s not accepted in %0d cycles", what, timeout));
        ok = 0;
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic write_line(input logic [`BZ_IOID_W-1:0] id, input logic [39:0] la,
                            input logic [511:0] data, input logic [63:0] strb,
                            output logic [1:0] resp, output bit ok);
    int waited;
    awid    <= id;
    awaddr  <= {la, 6'b0};
    awlen   <= `BZ_AXI_LEN_LINE;
    awsize  <= `BZ_AXI_SIZE_32B;
    awburst <= `BZ_AXI_BURST_INCR;
    awvalid <= 1'b1;
    wait_ready(0, "AW", ok);
    awvalid <= 1'b0;
    if (!ok) return;
    for (int beat = 0; beat < 2; beat++) begin
      wdata  <= data[beat*256+:256];
      wstrb  <= strb[beat*32+:32];
      wlast  <= beat == 1;
      wvalid <= 1'b1;
      wait_ready(1, "W", ok);
      wvalid <= 1'b0;
      if (!ok) return;
    end
    bready <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!bvalid) begin
      waited++;
      if (waited > timeout) begin
        tb_error("I/O port: no write response");
        ok = 0;
        bready <= 1'b0;
        return;
      end
      @(posedge clk);
    end
    if (bid != id) tb_error($sformatf("I/O port: BID %0d for write with id %0d", bid, id));
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read_line(input logic [`BZ_IOID_W-1:0] id, input logic [39:0] la,
                           output logic [511:0] data, output logic [1:0] resp, output bit ok);
    int waited;
    arid    <= id;
    araddr  <= {la, 6'b0};
    arlen   <= `BZ_AXI_LEN_LINE;
    arsize  <= `BZ_AXI_SIZE_32B;
    arburst <= `BZ_AXI_BURST_INCR;
    arvalid <= 1'b1;
    wait_ready(2, "AR", ok);
    arvalid <= 1'b0;
    if (!ok) return;
    rready <= 1'b1;
    resp = `BZ_AXI_RESP_OKAY;
    for (int beat = 0; beat < 2; beat++) begin
      waited = 0;
      @(posedge clk);
      while (!rvalid) begin
        waited++;
        if (waited > timeout) begin
          tb_error("I/O port: read data missing");
          ok = 0;
          rready <= 1'b0;
          return;
        end
        @(posedge clk);
      end
      if (rid != id) tb_error($sformatf("I/O port: RID %0d for read with id %0d", rid, id));
      if (rlast != (beat == 1)) tb_error("I/O port: RLAST on the wrong beat");
      if (rresp != `BZ_AXI_RESP_OKAY) resp = rresp;
      data[beat*256+:256] = rdata;
    end
    rready <= 1'b0;
  endtask

endmodule
