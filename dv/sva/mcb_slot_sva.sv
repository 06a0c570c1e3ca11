// Input slot checker

module mcb_slot_sva #(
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
    input logic             full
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

  wire in_held = in_valid && !in_ready;
  wire out_held = out_valid && !out_ready;

  // Ready is the empty flag and the hold alone
  a_ready_empty :
  assert property (@(posedge clk) disable iff (!checking) in_ready == (!full && !in_hold));

  // An offered request not taken by the consumer is kept, so the consumer sees it again
  a_out_held :
  assert property (@(posedge clk) disable iff (!checking) out_held |=> out_valid && full);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!checking) out_held |=> $stable(out_data));

  // A request taken by the consumer from the input leaves the slot empty
  a_pass_through :
  assert property (@(posedge clk) disable iff (!checking)
      !full && in_valid && !in_hold |-> out_valid && (out_data == in_data));
  a_hold_not_offered :
  assert property (@(posedge clk) disable iff (!checking) !full && in_hold |-> !out_valid);
  a_taken_empty :
  assert property (@(posedge clk) disable iff (!checking) out_valid && out_ready |=> !full);

  // Input held until taken
  a_in_held :
  assert property (@(posedge clk) disable iff (!checking) in_held |=> in_valid);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!checking) in_held |=> $stable(in_data));

endmodule

bind mcb_slot mcb_slot_sva #(
    .WIDTH(WIDTH)
) u_mcb_slot_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_hold  (in_hold),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .full     (full_q)
);
