`include "bz_defs.vh"

module bz_sf_bank (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rd_en,
    input  wire [`BZ_SET_BITS-1:0] rd_set,
    input  wire                    wr_en,
    input  wire                    wr_all,
    input  wire [`BZ_SET_BITS-1:0] wr_set,
    input  wire [   `BZ_ROW_W-1:0] wr_row,
    output wire [   `BZ_ROW_W-1:0] rd_row
);

  localparam SET_BITS = `BZ_SET_BITS;
  localparam BANK_BITS = `BZ_BANK_BITS;
  localparam BANKS = 1 << BANK_BITS;
  localparam ROW_ADDR_W = SET_BITS - BANK_BITS;
  localparam ROWS = 1 << ROW_ADDR_W;
  localparam ROW_W = `BZ_ROW_W;

  wire [ROW_ADDR_W-1:0] rd_addr;
  wire [ROW_ADDR_W-1:0] wr_addr;
  wire [ROW_W-1:0] bank_rdata[0:BANKS-1];

  assign rd_addr = rd_set[SET_BITS-1:BANK_BITS];
  assign wr_addr = wr_set[SET_BITS-1:BANK_BITS];

  genvar b;
  generate
    if (BANK_BITS == 0) begin : g_one
      wire ram_en;
      wire ram_we;

      // the init walk writes through the same port
      assign ram_en = rd_en || wr_en || wr_all;
      assign ram_we = wr_en || wr_all;

      bz_ram_1rw #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_we ? wr_addr : rd_addr),
          .wdata(wr_row),
          .rdata(bank_rdata[0])
      );

      assign rd_row = bank_rdata[0];

      /* verilator lint_off UNUSEDSIGNAL */
      // one bank: nothing to select, reset only used with banks
      wire unused_rst = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_multi
      reg  [BANK_BITS-1:0] rd_bank_reg;
      wire [BANK_BITS-1:0] rd_bank;
      wire [BANK_BITS-1:0] wr_bank;

      assign rd_bank = rd_set[BANK_BITS-1:0];
      assign wr_bank = wr_set[BANK_BITS-1:0];

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire rd_here;
        wire wr_here;

        assign rd_here = rd_en && (rd_bank == b);
        assign wr_here = wr_all || (wr_en && (wr_bank == b));

        bz_ram_1rw #(
            .WIDTH(ROW_W),
            .DEPTH(ROWS)
        ) u_ram (
            .clk  (clk),
            .en   (rd_here || wr_here),
            .we   (wr_here),
            .addr (wr_here ? wr_addr : rd_addr),
            .wdata(wr_row),
            .rdata(bank_rdata[b])
        );
      end

      // bank select for the row out in the next cycle
      always @(posedge clk) begin
        if (!rst_n) begin
          rd_bank_reg <= {BANK_BITS{1'b0}};
        end else if (rd_en) begin
          rd_bank_reg <= rd_bank;
        end
      end

      assign rd_row = bank_rdata[rd_bank_reg];
    end
  endgenerate

endmodule
