module bz_ram_asap7_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_W = 64;
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  // An array of up to four rows and one macro column is built from flip-flops,
  // because it would take a whole 128-row macro. Wider shallow arrays stay in
  // macros to keep the flip-flop count under its limit.
  localparam FLOPS = (DEPTH <= 4) && (WIDTH <= MACRO_W);
  localparam TOTAL_W = COLUMNS * MACRO_W;

  wire [TOTAL_W-1:0] wide_wdata;
  wire [TOTAL_W-1:0] wide_wmask;
  /* verilator lint_off UNUSEDSIGNAL */
  // the pad bits of the last column are never written or read
  wire [TOTAL_W-1:0] wide_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_wdata[WIDTH-1:0] = wr_data;
  assign wide_wmask[WIDTH-1:0] = wr_mask;
  assign rd_data = wide_rdata[WIDTH-1:0];

  genvar c;
  generate
    if (TOTAL_W > WIDTH) begin : g_pad
      assign wide_wdata[TOTAL_W-1:WIDTH] = {(TOTAL_W - WIDTH) {1'b0}};
      assign wide_wmask[TOTAL_W-1:WIDTH] = {(TOTAL_W - WIDTH) {1'b0}};
    end

    if (FLOPS) begin : g_flops
      reg     [WIDTH-1:0] row_reg     [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_reg;
      integer             b;

      always @(posedge clk) begin
        if (wr_en) begin
          for (b = 0; b < WIDTH; b = b + 1) begin
            if (wr_mask[b]) begin
              row_reg[wr_addr][b] <= wr_data[b];
            end
          end
        end
      end

      // a read of the row being written returns the old contents
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= row_reg[rd_addr];
        end
      end

      assign wide_rdata[WIDTH-1:0] = rd_data_reg;
      if (TOTAL_W > WIDTH) begin : g_pad_read
        assign wide_rdata[TOTAL_W-1:WIDTH] = {(TOTAL_W - WIDTH) {1'b0}};
      end
    end else if (DEPTH <= MACRO_DEPTH) begin : g_regfile
      wire [MACRO_ADDR_W-1:0] macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [MACRO_ADDR_W-1:0] macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        fakeregfile_128x64 u_regfile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MACRO_W+:MACRO_W]),
            .wen_in   (wr_en),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in (wide_wmask[c*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_no_macro
      // elaboration stops here: no register file macro fits this depth
      bz_ram_asap7_1r1w_no_macro_for_this_shape u_none ();
      assign wide_rdata = {TOTAL_W{1'b0}};
    end
  endgenerate

endmodule
