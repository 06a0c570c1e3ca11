// Inbound proxy closed-set checker

module mcb_in_proxy_accept_sva #(
    parameter int ENTRIES = 128,
    parameter int FILTER_SETS = 4096
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [            ENTRIES-1:0] ent_refused,
    input logic [            ENTRIES-1:0] ent_set_wait,
    input logic [            ENTRIES-1:0] ent_woken,
    input logic [            ENTRIES-1:0] ent_valid,
    input logic [            ENTRIES-1:0] ent_active,
    input logic [            ENTRIES-1:0] ent_taken,
    input logic [         ENTRIES*42-1:0] ent_line,
    input logic                           s1_activate,
    input logic                           s1_set_refused,
    input logic                           s1_woken,
    input logic                           s1_set_wait,
    input logic [    $clog2(ENTRIES)-1:0] s1_index,
    input logic                           alloc_refused,
    input logic                           alloc_served,
    input logic                           set_open_valid,
    input logic [$clog2(FILTER_SETS)-1:0] set_open_set,
    input logic [            ENTRIES-1:0] set_wake
);

  localparam int SetW = $clog2(FILTER_SETS);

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

  // Only a woken entry activates in a closed set, and a held entry is never the refused one
  a_closed_set_holds :
  assert property (@(posedge clk) disable iff (!checking) s1_activate && s1_set_refused |-> s1_woken);
  a_held_not_refused :
  assert property (@(posedge clk) disable iff (!checking) s1_set_wait |-> !ent_refused[s1_index]);
  a_held_noted :
  assert property (@(posedge clk) disable iff (!checking)
      s1_set_wait |=> ent_set_wait[held_index_q]);

  // A free entry carries no flag of the closed set
  a_free_no_flags :
  assert property (@(posedge clk) disable iff (!checking)
      ((ent_refused | ent_set_wait | ent_woken) & ~ent_valid) == '0);

  // Held and woken are exclusive, and woken ends at activation
  a_woken_not_held :
  assert property (@(posedge clk) disable iff (!checking) (ent_woken & ent_set_wait) == '0);
  a_woken_idle :
  assert property (@(posedge clk) disable iff (!checking) (ent_woken & ent_valid & ent_active) == '0);

  // Only entries held on a set are woken by its opening, and each one becomes woken unless it is
  // freed in the same cycle, as a taken WriteBack can be
  a_wake_held_only :
  assert property (@(posedge clk) disable iff (!checking) (set_wake & ~ent_set_wait) == '0);

  // Find the held entries whose set has no refused allocation and is not being opened
  logic [ENTRIES-1:0] stranded;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic closed;
      closed = set_open_valid && (ent_line[42*i+:SetW] == set_open_set);
      for (int j = 0; j < ENTRIES; j++) begin
        if (ent_valid[j] && ent_refused[j] && (ent_line[42*j+:SetW] == ent_line[42*i+:SetW])) begin
          closed = 1'b1;
        end
      end
      stranded[i] = ent_set_wait[i] && ent_valid[i] && !ent_active[i] && !ent_taken[i] && !closed;
    end
  end

  // A held entry always has a refused allocation in its set or is woken by the opening now
  a_held_has_opening :
  assert property (@(posedge clk) disable iff (!checking) stranded == '0);

  for (genvar k = 0; k < ENTRIES; k++) begin : g_wake
    a_wake_sets_woken :
    assert property (@(posedge clk) disable iff (!checking)
        set_wake[k] |=> ent_woken[k] || ent_active[k] || !ent_valid[k]);
  end

endmodule

bind mcb_in_proxy_accept mcb_in_proxy_accept_sva #(
    .ENTRIES    (ENTRIES),
    .FILTER_SETS(FILTER_SETS)
) u_accept_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_refused   (ent_refused_q),
    .ent_set_wait  (ent_set_wait_q),
    .ent_woken     (ent_woken_q),
    .ent_valid     (ent_valid),
    .ent_active    (ent_active),
    .ent_taken     (ent_taken),
    .ent_line      (ent_line),
    .s1_activate   (s1_activate),
    .s1_set_refused(s1_set_refused),
    .s1_woken      (s1_woken),
    .s1_set_wait   (s1_set_wait),
    .s1_index      (s1_index_q),
    .alloc_refused (alloc_refused),
    .alloc_served  (alloc_served),
    .set_open_valid(set_open_valid_q),
    .set_open_set  (set_open_set_q),
    .set_wake      (set_wake)
);
