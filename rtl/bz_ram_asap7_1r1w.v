module bz_ram_asap7_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_W = 64;

  generate
    if (DEPTH <= MACRO_DEPTH && WIDTH <= MACRO_W) begin : g_regfile
      wire [MACRO_W-1:0] macro_wdata = {{(MACRO_W - WIDTH) {1'b0}}, wr_data};
      wire [MACRO_W-1:0] macro_rdata;
      wire [MACRO_ADDR_W-1:0] macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [MACRO_ADDR_W-1:0] macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};

      fakeregfile_128x64 u_regfile (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata),
          .wen_in   (wr_en),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata),
          .wmask_in ({MACRO_W{1'b1}})
      );

      assign rd_data = macro_rdata[WIDTH-1:0];
    end else begin : g_no_macro
      // elaboration stops here: no register file macro fits this shape
      bz_ram_asap7_1r1w_no_macro_for_this_shape u_none ();
    end
  endgenerate

endmodule
