`include "bz_defs.vh"

module bz_sf_ecc_enc #(
    parameter DATA_W = `BZ_ENT_DATA_W
) (
    input  wire [   DATA_W-1:0] data,
    output wire [`BZ_ECC_W-1:0] check
);

  localparam HAMMING_W = `BZ_ECC_W - 1;
  localparam POSITIONS = DATA_W + HAMMING_W;

  function [`BZ_ECC_W-1:0] ecc_check;
    input [DATA_W-1:0] word;
    integer position;
    integer index;
    integer bit_index;
    reg [HAMMING_W-1:0] hamming;
    begin
      hamming = {HAMMING_W{1'b0}};
      index   = 0;
      for (position = 1; position <= POSITIONS; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          for (bit_index = 0; bit_index < HAMMING_W; bit_index = bit_index + 1) begin
            if (((position >> bit_index) & 1) != 0) begin
              hamming[bit_index] = hamming[bit_index] ^ word[index];
            end
          end
          index = index + 1;
        end
      end
      ecc_check = {(^word) ^ (^hamming), hamming};
    end
  endfunction

  assign check = ecc_check(data);

endmodule
