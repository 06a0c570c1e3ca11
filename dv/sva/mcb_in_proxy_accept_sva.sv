// Inbound proxy closed-set checker

module mcb_in_proxy_accept_sva #(
    parameter int ENTRIES = 128
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        ENTRIES-1:0] ent_refused,
    input logic [        ENTRIES-1:0] ent_set_wait,
    input logic [        ENTRIES-1:0] ent_valid,
    input logic [        ENTRIES-1:0] ent_active,
    input logic                       s1_activate,
    input logic                       s1_set_closed,
    input logic                       s1_set_wait,
    input logic                       s1_set_requeue,
    input logic [$clog2(ENTRIES)-1:0] s1_index,
    input logic                       alloc_refused,
    input logic                       alloc_served,
    input logic [        ENTRIES-1:0] set_wake
);

  logic checking;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (checking)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [$clog2(ENTRIES)-1:0] held_index_q;
  always_ff @(posedge clk) held_index_q <= s1_index;

  // A refused allocation belongs to an active entry until its way
  a_refused_active :
  assert property (@(posedge clk) disable iff (!checking)
      (ent_refused & ent_valid & ~ent_active) == '0);
  a_answer_one_kind :
  assert property (@(posedge clk) disable iff (!checking) !(alloc_refused && alloc_served));

  // Nothing activates in a closed set, and a held entry is never the refused one
  a_closed_set_holds :
  assert property (@(posedge clk) disable iff (!checking) s1_activate |-> !s1_set_closed);
  a_requeue_held :
  assert property (@(posedge clk) disable iff (!checking) s1_set_requeue |-> s1_set_wait && !s1_activate);
  a_held_not_refused :
  assert property (@(posedge clk) disable iff (!checking) s1_set_wait |-> !ent_refused[s1_index]);
  a_held_noted :
  assert property (@(posedge clk) disable iff (!checking)
      s1_set_wait |=> ent_set_wait[held_index_q]);

  // Only entries held on a set are woken by its opening
  a_wake_held_only :
  assert property (@(posedge clk) disable iff (!checking) (set_wake & ~ent_set_wait) == '0);

endmodule

bind mcb_in_proxy_accept mcb_in_proxy_accept_sva #(
    .ENTRIES(ENTRIES)
) u_accept_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_refused   (ent_refused_q),
    .ent_set_wait  (ent_set_wait_q),
    .ent_valid     (ent_valid),
    .ent_active    (ent_active),
    .s1_activate   (s1_activate),
    .s1_set_closed (s1_set_closed),
    .s1_set_wait   (s1_set_wait),
    .s1_set_requeue(s1_set_requeue),
    .s1_index      (s1_index_q),
    .alloc_refused (alloc_refused),
    .alloc_served  (alloc_served),
    .set_wake      (set_wake)
);
