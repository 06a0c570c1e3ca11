// Link transmit class queue

module mcb_link_tx_queue #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   drop,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   head_valid,
    output wire [      WIDTH-1:0] head_data,
    input  wire                   take,
    output wire [$clog2(DEPTH):0] count
);

  wire             fifo_in_ready;
  wire             fifo_out_valid;
  wire [WIDTH-1:0] fifo_out_data;
  wire             bypass_take;

  // Offer the arriving message to the arbiter while the queue is empty
  assign head_valid  = !drop && (fifo_out_valid || (in_valid && fifo_in_ready));
  assign head_data   = fifo_out_valid ? fifo_out_data : in_data;
  assign bypass_take = take && !fifo_out_valid;

  // Drain the queue and take every message while dropping
  mcb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && !bypass_take),
      .in_ready (fifo_in_ready),
      .in_data  (in_data),
      .out_valid(fifo_out_valid),
      .out_ready((take && fifo_out_valid) || drop),
      .out_data (fifo_out_data),
      .count    (count)
  );

  assign in_ready = fifo_in_ready;

endmodule
