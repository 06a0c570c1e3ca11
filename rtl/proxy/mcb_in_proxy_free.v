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

  reg  [     N-1:0] free_q;
  reg  [CountW-1:0] count_q;
  wire              pick_load;
  wire [IndexW-1:0] pick_load_index;

  // Free bits, all set after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {N{1'b1}};
    end else begin
      if (pop) begin
        free_q[pop_index] <= 1'b0;
      end
      if (push) begin
        free_q[push_index] <= 1'b1;
      end
    end
  end

  // Count free indices for the checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= N[CountW-1:0];
    end else begin
      count_q <= count_q + {{(CountW - 1) {1'b0}}, push} - {{(CountW - 1) {1'b0}}, pop};
    end
  end

  assign count = count_q;

  // Hand out free indices in rotating order, so they leave in index order after reset
  mcb_rr_pick #(
      .N(N)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (free_q),
      .take      (pop),
      .load      (pick_load),
      .load_index(pick_load_index),
      .pick_valid(available),
      .pick_index(pop_index)
  );

  // Only the picked index is read, as the pick clears its own request when taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_load = &{1'b0, pick_load, pick_load_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
