// CRC-32 contribution of the flit control field

module mcb_crc32_ctrl (
    input  wire [31:0] ctrl,
    output wire [31:0] part
);

  // Each module uses part of the shared table
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_crc32_matrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Use the control columns only, without the constant
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MCB_CRC32_W; bit_index = bit_index + 1) begin : g_bit
      assign part[bit_index] =
          ^(ctrl & MCB_CRC32_MATRIX[bit_index*MCB_CRC32_BODY_W+:MCB_CRC32_CTRL_W]);
    end
  endgenerate

endmodule
