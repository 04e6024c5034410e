module bz_ram_asap7_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam MACRO_W = 256;
  localparam DEEP = (DEPTH == 256) && (ADDR_W == 8);
  localparam SHALLOW = (DEPTH == 64) && (ADDR_W == 6);

  // macro columns
  localparam COLUMNS = DEEP ? WIDTH / MACRO_W : SHALLOW ? (WIDTH + MACRO_W - 1) / MACRO_W : 0;
  localparam REST = DEEP ? WIDTH % MACRO_W : 0;
  localparam TAIL_W = (REST == 0) ? 0 : (REST <= 64) ? 64 : (REST <= 128) ? 128 : MACRO_W;
  localparam TOTAL_W = (DEEP || SHALLOW) ? COLUMNS * MACRO_W + TAIL_W : WIDTH;

  wire [TOTAL_W-1:0] wide_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // the pad bits of the last macro are written as zero and never read
  wire [TOTAL_W-1:0] wide_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_wdata[WIDTH-1:0] = wdata;
  assign rdata = wide_rdata[WIDTH-1:0];

  genvar c;
  generate
    if (TOTAL_W > WIDTH) begin : g_pad
      assign wide_wdata[TOTAL_W-1:WIDTH] = {(TOTAL_W - WIDTH) {1'b0}};
    end

    if (DEEP) begin : g_deep
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
        );
      end

      // narrowest macro that holds the remaining bits
      if (TAIL_W == 64) begin : g_tail64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[COLUMNS*MACRO_W+:64]),
            .rd_out (wide_rdata[COLUMNS*MACRO_W+:64])
        );
      end else if (TAIL_W == 128) begin : g_tail128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[COLUMNS*MACRO_W+:128]),
            .rd_out (wide_rdata[COLUMNS*MACRO_W+:128])
        );
      end else if (TAIL_W == MACRO_W) begin : g_tail256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[COLUMNS*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[COLUMNS*MACRO_W+:MACRO_W])
        );
      end
    end else if (SHALLOW) begin : g_shallow
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_unsupported
      // Elaboration stops here on purpose: only 256 and 64 rows have macros.
      // The missing module names the problem in the tool's error message.
      bz_ram_asap7_1rw_no_macro_for_this_depth u_no_macro ();
      assign wide_rdata = {TOTAL_W{1'b0}};
    end
  endgenerate

endmodule
