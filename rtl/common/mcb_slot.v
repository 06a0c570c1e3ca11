// One-entry input slot

module mcb_slot #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_hold,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              full_q;
  reg  [WIDTH-1:0] data_q;

  // A hold refuses the input without offering it
  wire             pass = in_valid && !in_hold;

  // Pass the input through while empty
  assign in_ready  = !full_q && !in_hold;
  assign out_valid = full_q || pass;
  assign out_data  = full_q ? data_q : in_data;

  // Keep what the consumer did not take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else begin
      full_q <= out_valid && !out_ready;
    end
  end

  always @(posedge clk) begin
    if (!full_q && pass) begin
      data_q <= in_data;
    end
  end

endmodule
