// Checker start flags

module mcb_sva_start (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic checking
);

  // A flop whose reset is low from time zero sees no reset edge in simulation and keeps its
  // random start value until the first clock edge in reset, so checks wait for that edge. The
  // flag needs a known start, so it takes a declaration value on purpose.
  logic released_q;
  /* verilator lint_off PROCASSINIT */
  logic reset_edge_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Use a flop for the release, so rst_n stays asynchronous only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  // Sample the reset on the clock only to find its first edge
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (!rst_n) reset_edge_q <= 1'b1;
  end
  /* verilator lint_on SYNCASYNCNET */

  assign reset_seen = reset_edge_q;
  assign checking   = released_q && reset_edge_q;

endmodule
