// Port stubs of the ASAP7 macros, for lint only. The pins follow the liberty files of the
// platform, and every output is left undriven.

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule

module fakeram_256x128 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [127:0] wd_in,
    output wire [127:0] rd_out
);
endmodule

module fakeram_256x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);
endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
endmodule
