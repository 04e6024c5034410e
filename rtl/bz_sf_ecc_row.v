`include "bz_defs.vh"

module bz_sf_ecc_row (
    input wire clk,
    input wire rst_n,

    // row in F2
    input wire                             valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the stored check bits reach this stage as syndromes
    input wire [            `BZ_ROW_W-1:0] row,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BZ_SF_WAYS*`BZ_ECC_W-1:0] syndrome,
    input wire [         `BZ_SET_BITS-1:0] set,
    input wire                             repeat_err,

    output wire [`BZ_SF_WAYS*`BZ_ENT_W-1:0] fixed_row,
    output wire [          `BZ_SF_WAYS-1:0] err_way,
    output wire                             any_err,
    output wire                             ecc_valid,
    output wire                             ecc_double,
    output wire [         `BZ_SET_BITS-1:0] ecc_set,
    output wire [            `BZ_WAY_W-1:0] ecc_way
);

  localparam SET_BITS = `BZ_SET_BITS;
  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam DATA_W = `BZ_ENT_DATA_W;
  localparam ECC_W = `BZ_ECC_W;

  // correction of every way
  wire [WAYS-1:0] double_way;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_fix
      /* verilator lint_off UNUSEDSIGNAL */
      // every error is corrected or cleared alike, only doubles are told apart
      wire single_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign err_way[w] = |syndrome[w*ECC_W+:ECC_W];

      bz_sf_ecc_fix u_fix (
          .data      (row[w*ENTRY_W+:DATA_W]),
          .syndrome  (syndrome[w*ECC_W+:ECC_W]),
          .fixed     (fixed_row[w*ENTRY_W+:ENTRY_W]),
          .single_err(single_unused),
          .double_err(double_way[w])
      );
    end
  endgenerate

  assign any_err = |err_way;

  // error log, once per error (younger reads of the same row are repeats)
  reg     [   WAY_W-1:0] err_way_idx;
  integer                err_index;
  reg                    ecc_valid_reg;
  reg                    ecc_double_reg;
  reg     [SET_BITS-1:0] ecc_set_reg;
  reg     [   WAY_W-1:0] ecc_way_reg;

  always @* begin
    err_way_idx = {WAY_W{1'b0}};
    for (err_index = WAYS - 1; err_index >= 0; err_index = err_index - 1) begin
      if (double_way[err_index] || (err_way[err_index] && !(|double_way))) begin
        err_way_idx = err_index[WAY_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_reg <= 1'b0;
    end else begin
      ecc_valid_reg <= valid && any_err && !repeat_err;
    end
  end

  always @(posedge clk) begin
    if (valid && any_err) begin
      ecc_double_reg <= |(double_way & err_way);
      ecc_set_reg    <= set;
      ecc_way_reg    <= err_way_idx;
    end
  end

  assign ecc_valid  = ecc_valid_reg;
  assign ecc_double = ecc_double_reg;
  assign ecc_set    = ecc_set_reg;
  assign ecc_way    = ecc_way_reg;

endmodule
