// FIFO handshake checker

module mcb_fifo_sva #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count
);

  localparam int CountW = $clog2(DEPTH) + 1;
  localparam logic [CountW-1:0] Full = DEPTH[CountW-1:0];

  // Start checking after the first reset
  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;
  wire [CountW-1:0] count_after = count + CountW'(push) - CountW'(pop);
  wire in_held = in_valid && !in_ready;
  wire out_held = out_valid && !out_ready;

  // Occupancy limits
  a_count_max :
  assert property (@(posedge clk) disable iff (!checking) count <= Full);
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!checking) count == Full |-> !in_ready);
  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!checking) count < Full |-> in_ready);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!checking) count == 0 |-> !out_valid);

  // Count follows the handshakes
  a_count_step :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> count == $past(count_after));

  // Output held until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!checking) out_held |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!checking) out_held |=> $stable(out_data));

  // Input held until taken
  a_in_held :
  assert property (@(posedge clk) disable iff (!checking) in_held |=> in_valid);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!checking) in_held |=> $stable(in_data));

endmodule

bind mcb_fifo mcb_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mcb_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
