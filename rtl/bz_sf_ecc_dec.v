`include "bz_defs.vh"

module bz_sf_ecc_dec (
    input  wire [`BZ_ENT_W-1:0] entry,
    output wire [`BZ_ECC_W-1:0] syndrome
);

  localparam DATA_W = `BZ_ENT_DATA_W;
  localparam HAMMING_W = `BZ_ECC_W - 1;

  wire [`BZ_ECC_W-1:0] check;

  bz_sf_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (entry[DATA_W-1:0]),
      .check(check)
  );

  wire [HAMMING_W-1:0] position;

  // syndrome bits c0..c5, then the parity of the whole stored word
  assign position = check[HAMMING_W-1:0] ^ entry[DATA_W+:HAMMING_W];
  assign syndrome = {check[HAMMING_W] ^ entry[DATA_W+HAMMING_W] ^ (^position), position};

endmodule
