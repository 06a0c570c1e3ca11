// Flit body CRC-32

module mcb_crc32 (
    input  wire [543:0] body,
    output wire [ 31:0] crc
);

  // Each module uses part of the shared table
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_crc32_matrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // XOR the masked body into each CRC bit
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MCB_CRC32_W; bit_index = bit_index + 1) begin : g_bit
      assign crc[bit_index] = ^(body & MCB_CRC32_MATRIX[bit_index*MCB_CRC32_BODY_W+:MCB_CRC32_BODY_W])
          ^ MCB_CRC32_CONST[bit_index];
    end
  endgenerate

endmodule
