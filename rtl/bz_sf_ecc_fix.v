`include "bz_defs.vh"

module bz_sf_ecc_fix (
    input  wire [`BZ_ENT_DATA_W-1:0] data,
    input  wire [     `BZ_ECC_W-1:0] syndrome,
    output wire [     `BZ_ENT_W-1:0] fixed,
    output wire                      single_err,
    output wire                      double_err
);

  localparam DATA_W = `BZ_ENT_DATA_W;
  localparam HAMMING_W = `BZ_ECC_W - 1;
  localparam POSITIONS = DATA_W + HAMMING_W;
  localparam [HAMMING_W:0] POSITION_LAST = POSITIONS;

  function [DATA_W-1:0] flip_mask;
    input [HAMMING_W-1:0] position_in;
    integer position;
    integer index;
    begin
      flip_mask = {DATA_W{1'b0}};
      index     = 0;
      for (position = 1; position <= POSITIONS; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (position[HAMMING_W-1:0] == position_in) begin
            flip_mask[index] = 1'b1;
          end
          index = index + 1;
        end
      end
    end
  endfunction

  wire [HAMMING_W-1:0] position;
  wire                 parity;
  wire [   DATA_W-1:0] data_fixed;
  wire [`BZ_ECC_W-1:0] check_fixed;

  assign position = syndrome[HAMMING_W-1:0];
  assign parity = syndrome[HAMMING_W];
  assign single_err = parity && ({1'b0, position} <= POSITION_LAST);
  assign double_err = (parity && !single_err) || (!parity && (position != {HAMMING_W{1'b0}}));

  assign data_fixed = data ^ flip_mask(position);

  bz_sf_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data_fixed),
      .check(check_fixed)
  );

  // a double error leaves an all-zero entry, which is a valid invalid entry
  assign fixed = double_err ? {`BZ_ENT_W{1'b0}} : {check_fixed, data_fixed};

endmodule
