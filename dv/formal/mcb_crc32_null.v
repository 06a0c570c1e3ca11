// CRC stand-ins for the link proof

// The proof replaces the CRC by a constant so that the solver need not reason about the XOR
// matrix. A flit is then good exactly when its CRC field is untouched, which is the channel
// model's assumption that the CRC rejects every corrupted flit. The simulation checks the real
// CRC against zlib.

module mcb_crc32 (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [543:0] body,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 31:0] crc
);

  assign crc = 32'h10D76EAD;

endmodule

module mcb_crc32_slots (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [511:0] slots,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 31:0] part
);

  assign part = 32'd0;

endmodule

module mcb_crc32_ctrl (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] part
);

  assign part = 32'd0;

endmodule
