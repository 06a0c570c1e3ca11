// Inbound proxy index free list

module mcb_in_proxy_free #(
    parameter integer N = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 pop,
    output wire                 available,
    output wire [$clog2(N)-1:0] pop_index,
    input  wire                 push,
    input  wire [$clog2(N)-1:0] push_index,
    output wire [  $clog2(N):0] count
);

  localparam integer IndexW = $clog2(N);
  localparam integer CountW = IndexW + 1;

  reg  [CountW-1:0] fresh_q;
  wire              fresh_left;
  wire              fifo_in_ready;
  wire              fifo_out_valid;
  wire [IndexW-1:0] fifo_out_data;
  wire [CountW-1:0] fifo_count;

  // Hand out every index once after reset, then recycle freed ones
  assign fresh_left = (fresh_q != N[CountW-1:0]);
  assign available = fresh_left || fifo_out_valid;
  assign pop_index = fresh_left ? fresh_q[IndexW-1:0] : fifo_out_data;
  assign count = (N[CountW-1:0] - fresh_q) + fifo_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {CountW{1'b0}};
    end else if (pop && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Freed indices
  mcb_fifo #(
      .WIDTH(IndexW),
      .DEPTH(N)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_index),
      .out_valid(fifo_out_valid),
      .out_ready(pop && !fresh_left),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Only the checker reads the push room, as the indices never exceed the depth
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_in_ready = fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
