// Reset synchronizer

module mcb_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out,
    output wire release_out
);

  // The last stage drives the asynchronous reset of the whole block by intent
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  reg       busy_q;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Copy the last stage for data use, so the reset net reaches clear pins only. The copy is set
  // in reset and holds the inverse, because synthesis merges two identical flops into one.
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= !sync_q[0];
    end
  end

  assign rst_n_out   = sync_q[1];
  assign release_out = !busy_q;

endmodule
