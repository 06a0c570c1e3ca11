// CRC-32 test top

module mcb_crc32_tb (
    input  wire [543:0] body,
    output wire [ 31:0] crc,
    output wire [ 31:0] slots_part,
    output wire [ 31:0] ctrl_part
);

  mcb_crc32 u_crc (
      .body(body),
      .crc (crc)
  );

  mcb_crc32_slots u_slots (
      .slots(body[543:32]),
      .part (slots_part)
  );

  mcb_crc32_ctrl u_ctrl (
      .ctrl(body[31:0]),
      .part(ctrl_part)
  );

endmodule
