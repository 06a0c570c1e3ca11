// Skid buffer handshake checker

module mcb_skid_sva #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_hold,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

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
  wire [1:0] count = 2'(out_valid) + 2'(skid_valid);
  wire [1:0] count_after = count + 2'(push) - 2'(pop);
  wire in_held = in_valid && !in_ready;
  wire out_held = out_valid && !out_ready;

  // Occupancy limits, with the skid entry used only behind a held output
  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!checking) skid_valid |-> out_valid);
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!checking) count == 2'd2 |-> !in_ready);
  a_hold_refuses :
  assert property (@(posedge clk) disable iff (!checking) in_hold |-> !in_ready);
  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!checking) count < 2'd2 && !in_hold |-> in_ready);

  // Count follows the handshakes, so nothing is popped when empty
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

bind mcb_skid mcb_skid_sva #(
    .WIDTH(WIDTH)
) u_mcb_skid_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_hold   (in_hold),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid_q)
);
