// CRC-32 contribution of the flit slots

module mcb_crc32_slots (
    input  wire [511:0] slots,
    output wire [ 31:0] part
);

  // Each module uses part of the shared table
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_crc32_matrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SlotsW = MCB_CRC32_BODY_W - MCB_CRC32_CTRL_W;

  // Use the slot columns only, without the constant
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MCB_CRC32_W; bit_index = bit_index + 1) begin : g_bit
      assign part[bit_index] =
          ^(slots & MCB_CRC32_MATRIX[bit_index*MCB_CRC32_BODY_W+MCB_CRC32_CTRL_W+:SlotsW]);
    end
  endgenerate

endmodule
