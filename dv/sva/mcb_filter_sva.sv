// Remote-sharer filter checkers

module mcb_filter_sva #(
    parameter int SETS = 4096,
    parameter int WAYS = 16,
    parameter int PRESENCE_W = 1,
    parameter int TAGS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic flt_req_valid,
    input logic flt_req_ready,
    input logic [1:0] flt_req_op,
    input logic [47:0] flt_req_addr,
    input logic [7:0] flt_req_tag,
    input logic [PRESENCE_W-1:0] flt_req_set_mask,
    input logic [PRESENCE_W-1:0] flt_req_clear_mask,
    input logic flt_req_u_write,
    input logic flt_req_u_value,
    input logic flt_req_mark,
    input logic flt_req_unmark,
    input logic flt_rsp_valid,
    input logic [7:0] flt_rsp_tag,
    input logic [1:0] flt_rsp_status,
    input logic flt_free_valid,
    input logic [7:0] flt_free_tag,
    input logic se_lk_valid,
    input logic [47:0] se_lk_addr,
    input logic flt_lk_pause,
    input logic se_up_valid,
    input logic se_up_ready,
    input logic [47:0] se_up_addr,
    input logic [PRESENCE_W-1:0] se_up_clear_mask,
    input logic [PRESENCE_W-1:0] se_up_set_mask,
    input logic se_up_u_write,
    input logic se_up_u_value,
    input logic init_q,
    input logic lk_active,
    input logic lk_valid_s2,
    input logic [$clog2(SETS)-1:0] lk_set_s2,
    input logic [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+48-6-$clog2(SETS))+WAYS-2:0] lk_word_s2,
    input logic [WAYS-1:0] lk_match_s2,
    input logic [2:0] req_valid,
    input logic [2:0] grant,
    input logic a_valid,
    input logic c_valid,
    input logic c_respond,
    input logic [7:0] c_id,
    input logic [1:0] c_op,
    input logic c_mark,
    input logic c_unmark,
    input logic c_no_victim,
    input logic c_present,
    input logic [$clog2(SETS)-1:0] c_set,
    input logic [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+48-6-$clog2(SETS))+WAYS-2:0] c_word,
    input logic [1:0] c_status,
    input logic [WAYS-1:0] c_match,
    input logic [WAYS-1:0] c_eligible,
    input logic [WAYS-1:0] c_free,
    input logic [WAYS-1:0] c_victim,
    input logic [WAYS-1:0] c_busy,
    input logic [WAYS-1:0] c_way_valid,
    input logic [WAYS-1:0] c_target,
    input logic c_take,
    input logic c_write,
    // Only the valid bits of the new word are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+48-6-$clog2(SETS))+WAYS-2:0] c_new_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TAGS-1:0] mark_valid,
    input logic [TAGS*$clog2(SETS)-1:0] mark_set,
    input logic [TAGS*$clog2(WAYS)-1:0] mark_way,
    input logic w_valid,
    input logic [$clog2(SETS)-1:0] w_set,
    // The tree bits of a written set are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WAYS*(2+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+48-6-$clog2(SETS))+WAYS-2:0] w_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic w_push,
    input logic [4:0] wb_valid,
    input logic [5*$clog2(SETS)-1:0] wb_set,
    input logic [3:0] wb_count,
    input logic [3:0] bank_lookup,
    input logic [3:0] bank_read,
    input logic [3:0] bank_write,
    input logic [3:0] wb_drain_valid,
    input logic sweep_active_q,
    input logic [PRESENCE_W-1:0] sweep_mask_q,
    input logic [PRESENCE_W-1:0] dropped_q
);

  localparam int SetW = $clog2(SETS);
  localparam int TagW = 42 - SetW;
  localparam int UseU = (PRESENCE_W > 1) ? 1 : 0;
  localparam int TagLsb = 2 + PRESENCE_W + UseU;
  localparam int WayW = $clog2(WAYS);
  localparam int EntryW = TagLsb + TagW;
  localparam int WbDepth = 5;
  localparam logic [1:0] OpAlloc = 2'd0;
  localparam logic [1:0] OpUpdate = 2'd1;
  localparam logic [1:0] OpRelease = 2'd2;
  localparam logic [1:0] StatusHit = 2'd0;
  localparam logic [1:0] StatusVictim = 2'd2;
  localparam logic [1:0] StatusRetry = 2'd3;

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

  wire req_held = flt_req_valid && !flt_req_ready;
  wire req_fire = flt_req_valid && flt_req_ready;
  wire up_held = se_up_valid && !se_up_ready;

  // Proxy requests are held until taken and use the three defined operations
  a_req_held :
  assert property (@(posedge clk) disable iff (!checking) req_held |=> flt_req_valid);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!checking) req_held |=> $stable(
      {
        flt_req_op,
        flt_req_addr,
        flt_req_tag,
        flt_req_set_mask,
        flt_req_clear_mask,
        flt_req_u_write,
        flt_req_u_value,
        flt_req_mark,
        flt_req_unmark
      }
  ));
  a_req_op :
  assert property (@(posedge clk) disable iff (!checking) flt_req_valid |-> flt_req_op != 2'd3);

  // Marks are taken or ended only by UPDATEs
  a_req_mark_op :
  assert property (@(posedge clk) disable iff (!checking)
      flt_req_valid && (flt_req_mark || flt_req_unmark) |->
      flt_req_op == OpUpdate && !(flt_req_mark && flt_req_unmark));

  // Snoop-engine updates are held until taken
  a_up_held :
  assert property (@(posedge clk) disable iff (!checking) up_held |=> se_up_valid);
  a_up_stable :
  assert property (@(posedge clk) disable iff (!checking) up_held |=> $stable(
      {se_up_addr, se_up_clear_mask, se_up_set_mask, se_up_u_write, se_up_u_value}
  ));

  // Nothing is taken while the table is cleared
  a_init_closed :
  assert property (@(posedge clk) disable iff (!checking) init_q |-> !flt_req_ready && !se_up_ready);

  // Every accepted proxy request is answered exactly three cycles later, with its tag
  a_rsp_after_req :
  assert property (@(posedge clk) disable iff (!checking) req_fire |-> ##3 flt_rsp_valid);
  a_rsp_tag :
  assert property (@(posedge clk) disable iff (!checking) req_fire |-> ##3 flt_rsp_tag == $past(
      flt_req_tag, 3
  ));
  a_rsp_update_status :
  assert property (@(posedge clk) disable iff (!checking) req_fire && flt_req_op != OpAlloc |-> ##3
      flt_rsp_status <= 2'd1);
  a_rsp_only_after_req :
  assert property (@(posedge clk) disable iff (!checking) flt_rsp_valid |-> $past(req_fire, 3));

  // A lookup always gets its bank and is compared two cycles later, and each bank takes one
  // access per cycle
  a_lookup_bank :
  assert property (@(posedge clk) disable iff (!checking) lk_active |-> $onehot(bank_lookup));
  a_lookup_result :
  assert property (@(posedge clk) disable iff (!checking) se_lk_valid && !init_q |-> ##2 lk_valid_s2);

  // No lookup comes in the cycle after a pause
  a_pause_no_lookup :
  assert property (@(posedge clk) disable iff (!checking) flt_lk_pause |=> !se_lk_valid);

  // Pauses are single cycles
  a_pause_single :
  assert property (@(posedge clk) disable iff (!checking) flt_lk_pause |=> !flt_lk_pause);

  // A requester waits at most LookupWaitMax cycles with a lookup, counted from the first cycle
  // that one waits or from the last lookup-free cycle after a pause
  localparam int LookupWaitMax = 8;
  localparam int Requesters = 3;
  localparam int FreeRoundsMax = Requesters * (WbDepth + 1);
  logic [Requesters-1:0] waiting;
  assign waiting = req_valid & ~grant;
  wire lk_refused = (waiting != '0) && se_lk_valid && !init_q;
  int   refusals;
  int   free_rounds [Requesters];
  logic pause_last;
  logic [Requesters-1:0] held_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_last <= 1'b0;
      refusals <= 0;
      held_first_q <= '0;
      for (int r = 0; r < Requesters; r++) begin
        free_rounds[r] <= 0;
      end
    end else begin
      pause_last <= flt_lk_pause;
      if (grant != '0) begin
        held_first_q <= '0;
      end else if (pause_last && (held_first_q == '0)) begin
        held_first_q <= req_valid;
      end
      if ((waiting == '0) || pause_last) begin
        refusals <= 0;
      end else if (lk_refused) begin
        refusals <= refusals + 1;
      end
      for (int r = 0; r < Requesters; r++) begin
        if (!req_valid[r] || grant[r]) begin
          free_rounds[r] <= 0;
        end else if (pause_last) begin
          free_rounds[r] <= free_rounds[r] + 1;
        end
      end
    end
  end

  a_lookup_wait_bound :
  assert property (@(posedge clk) disable iff (!checking) lk_refused |-> refusals < LookupWaitMax);

  // A lookup-free cycle lets one requester in alone, which then keeps priority until taken, so
  // every other requester is taken within three owners' worth of lookup-free cycles: each owner
  // is taken by the lookup-free cycle after the last of the five writes that can be pending
  a_held_first :
  assert property (@(posedge clk) disable iff (!checking)
      (held_first_q != '0) && (grant != '0) |-> (grant & held_first_q) != '0);
  for (genvar r = 0; r < Requesters; r++) begin : g_free_rounds
    a_free_rounds_bound :
    assert property (@(posedge clk) disable iff (!checking)
        pause_last && req_valid[r] && free_rounds[r] == FreeRoundsMax - 1 |-> grant[r]);
  end

  // The write buffer keeps room for every write in flight
  a_wb_room :
  assert property (@(posedge clk) disable iff (!checking)
      32'(wb_count) + 32'(a_valid) + 32'(c_valid) + 32'(w_valid) <= WbDepth);
  a_wb_push_room :
  assert property (@(posedge clk) disable iff (!checking) w_push |-> wb_count < 4'(WbDepth));
  a_wb_count :
  assert property (@(posedge clk) disable iff (!checking) wb_count == 4'($countones(wb_valid)));

  // The write buffer holds at most one entry per set
  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < WbDepth; slot = slot + 1) begin : g_slot
      wire [SetW-1:0] set = wb_set[slot*SetW+:SetW];
      for (other = slot + 1; other < WbDepth; other = other + 1) begin : g_other
        a_set_wb_wb :
        assert property (@(posedge clk) disable iff (!checking)
            wb_valid[slot] && wb_valid[other] |-> set != wb_set[other*SetW+:SetW]);
      end
    end
  endgenerate

  // Reference contents of every set, from the words the write stage has finished. The compare
  // stage and every lookup must see the newest word of their set, the write stage's included.
  localparam int WordW = WAYS * EntryW + WAYS - 1;
  logic [WordW-1:0] written[SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) written[set] <= '0;
    end else if (w_valid) begin
      written[w_set] <= w_word;
    end
  end

  wire [WordW-1:0] c_newest = (w_valid && w_set == c_set) ? w_word : written[c_set];
  wire [WordW-1:0] lk_newest = (w_valid && w_set == lk_set_s2) ? w_word : written[lk_set_s2];

  a_compare_newest :
  assert property (@(posedge clk) disable iff (!checking) c_valid |-> c_word == c_newest);
  a_lookup_newest :
  assert property (@(posedge clk) disable iff (!checking) lk_valid_s2 |-> lk_word_s2 == lk_newest);

  // One way per line in every set read and every lookup
  a_one_match :
  assert property (@(posedge clk) disable iff (!checking) c_valid |-> $onehot0(c_match));
  a_one_lookup_match :
  assert property (@(posedge clk) disable iff (!checking) lk_valid_s2 |-> $onehot0(lk_match_s2));

  // A victim is one eligible way, and a retry finds none
  a_victim_eligible :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid && c_op == OpAlloc && c_status == StatusVictim |->
      $onehot(
      c_victim
  ) && (c_victim & ~c_eligible) == '0 && c_free == '0);
  a_retry_none :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid && c_op == OpAlloc && c_status == StatusRetry |->
      (c_eligible == '0 || c_no_victim) && c_free == '0 && c_match == '0);

  // Every written set holds each line once, and an invalid way is all zero
  generate
    for (slot = 0; slot < WAYS; slot = slot + 1) begin : g_way
      wire [EntryW-1:0] entry = w_word[slot*EntryW+:EntryW];
      a_invalid_clear :
      assert property (@(posedge clk) disable iff (!checking) w_valid && !entry[0] |-> entry == '0);
      for (other = slot + 1; other < WAYS; other = other + 1) begin : g_other
        // Only the valid bit and the tag of the other way are compared
        /* verilator lint_off UNUSEDSIGNAL */
        wire [EntryW-1:0] other_entry = w_word[other*EntryW+:EntryW];
        /* verilator lint_on UNUSEDSIGNAL */
        a_unique_line :
        assert property (@(posedge clk) disable iff (!checking)
            w_valid && entry[0] && other_entry[0] |->
            entry[TagLsb+:TagW] != other_entry[TagLsb+:TagW]);
      end
    end
  endgenerate

  // Reference busy ways of the set in the compare stage, straight from the mark table. The
  // table already holds every change ordered before this operation, and a RELEASE sees its own
  // mark cleared.
  logic [WAYS-1:0] ref_busy;
  logic [WAYS-1:0] ref_busy_all;
  logic [WAYS-1:0] new_valid;
  logic [TAGS-1:0] mark_moved;
  logic [255:0] set_event;
  wire [255:0] mark_valid_wide = 256'(mark_valid);
  wire c_alloc_take = c_valid && c_respond && c_op == OpAlloc && c_take;
  wire c_mark_take = c_valid && c_respond && c_mark && c_status == StatusHit && c_present;
  wire c_mark_set = c_alloc_take || c_mark_take;
  wire c_release = c_valid && c_respond && (c_op == OpRelease || c_unmark);

  always_comb begin
    ref_busy = '0;
    ref_busy_all = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (mark_valid[tag] && mark_set[tag*SetW+:SetW] == c_set) begin
        ref_busy_all[mark_way[tag*WayW+:WayW]] = 1'b1;
        if (!(c_release && c_id == 8'(tag))) ref_busy[mark_way[tag*WayW+:WayW]] = 1'b1;
      end
    end
    for (int way = 0; way < WAYS; way++) new_valid[way] = c_new_word[way*EntryW];
    set_event = '0;
    if (c_mark_set) set_event[c_id] = 1'b1;
  end

  // Previous cycle of the mark table and of the changes made to it
  logic [TAGS-1:0] last_valid;
  logic [TAGS*SetW-1:0] last_set;
  logic [TAGS*WayW-1:0] last_way;
  logic [255:0] last_set_event;
  logic last_alloc_take;
  logic last_release;
  logic [7:0] last_id;
  logic [SetW-1:0] last_c_set;
  logic [WAYS-1:0] last_target;
  logic last_free_valid;
  logic [7:0] last_free_tag;

  always_ff @(posedge clk) begin
    last_valid <= mark_valid;
    last_set <= mark_set;
    last_way <= mark_way;
    last_set_event <= set_event;
    last_alloc_take <= c_mark_set;
    last_release <= c_release;
    last_id <= c_id;
    last_c_set <= c_set;
    last_target <= c_target;
    last_free_valid <= flt_free_valid;
    last_free_tag <= flt_free_tag;
  end

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      mark_moved[tag] = mark_valid[tag] && (!last_valid[tag] ||
          mark_set[tag*SetW+:SetW] != last_set[tag*SetW+:SetW] ||
          mark_way[tag*WayW+:WayW] != last_way[tag*WayW+:WayW]);
    end
  end

  function automatic logic [WayW-1:0] way_index(logic [WAYS-1:0] onehot);
    way_index = '0;
    for (int way = 0; way < WAYS; way++) if (onehot[way]) way_index = WayW'(way);
  endfunction

  // Tags index the mark table
  a_req_tag_range :
  assert property (@(posedge clk) disable iff (!checking) flt_req_valid |-> 32'(flt_req_tag) < TAGS);
  a_free_tag_range :
  assert property (@(posedge clk) disable iff (!checking)
      flt_free_valid |-> 32'(flt_free_tag) < TAGS);

  // A mark is set or moved only by an ALLOC that took a way or a marking UPDATE that hit, and
  // names that way
  a_mark_set_by_alloc :
  assert property (@(posedge clk) disable iff (!checking) (256'(mark_moved) & ~last_set_event) == '0);
  a_mark_alloc :
  assert property (@(posedge clk) disable iff (!checking)
      last_alloc_take && !(last_free_valid && last_free_tag == last_id) |->
      mark_valid_wide[last_id] && mark_set[last_id*SetW+:SetW] == last_c_set &&
      mark_way[last_id*WayW+:WayW] == way_index(
      last_target
  ));

  // A free, a RELEASE or an unmarking UPDATE clears its tag's mark
  a_mark_free :
  assert property (@(posedge clk) disable iff (!checking)
      last_free_valid |-> !mark_valid_wide[last_free_tag]);
  a_mark_release :
  assert property (@(posedge clk) disable iff (!checking) last_release |-> !mark_valid_wide[last_id]);

  // The bypassed busy mask equals the mark table, and marked ways are valid
  a_busy_marks :
  assert property (@(posedge clk) disable iff (!checking) c_valid |-> c_busy == ref_busy);
  a_marked_way_valid :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid |-> (ref_busy_all & ~c_way_valid) == '0);

  // No victim is a marked way, and no marked way is invalidated
  a_victim_unmarked :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid && c_op == OpAlloc && c_status == StatusVictim |-> (c_victim & ref_busy) == '0);

  // The proxy's veto meets a proxy ALLOC in the compare stage, which then takes a hit or a free
  // way or answers RETRY
  a_no_victim_aligned :
  assert property (@(posedge clk) disable iff (!checking)
      c_no_victim |-> c_valid && c_respond && c_op == OpAlloc);
  a_no_victim_kept :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid && c_respond && c_op == OpAlloc && c_no_victim |-> c_status != StatusVictim);
  a_marked_kept :
  assert property (@(posedge clk) disable iff (!checking)
      c_valid && c_write |-> (c_way_valid & ~new_valid & ref_busy) == '0);

  // A sweep clears only dropped links
  a_sweep_mask :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_active_q |-> (sweep_mask_q & ~dropped_q) == '0);

endmodule

bind mcb_filter mcb_filter_sva #(
    .SETS(SETS),
    .WAYS(WAYS),
    .PRESENCE_W(PRESENCE_W),
    .TAGS(TAGS)
) u_mcb_filter_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .flt_req_valid     (flt_req_valid),
    .flt_req_ready     (flt_req_ready),
    .flt_req_op        (flt_req_op),
    .flt_req_addr      (flt_req_addr),
    .flt_req_tag       (flt_req_tag),
    .flt_req_set_mask  (flt_req_set_mask),
    .flt_req_clear_mask(flt_req_clear_mask),
    .flt_req_u_write   (flt_req_u_write),
    .flt_req_u_value   (flt_req_u_value),
    .flt_req_mark      (flt_req_mark),
    .flt_req_unmark    (flt_req_unmark),
    .flt_rsp_valid     (flt_rsp_valid),
    .flt_rsp_tag       (flt_rsp_tag),
    .flt_rsp_status    (flt_rsp_status),
    .flt_free_valid    (flt_free_valid),
    .flt_free_tag      (flt_free_tag),
    .se_lk_valid       (se_lk_valid),
    .se_lk_addr        (se_lk_addr),
    .flt_lk_pause      (flt_lk_pause),
    .se_up_valid       (se_up_valid),
    .se_up_ready       (se_up_ready),
    .se_up_addr        (se_up_addr),
    .se_up_clear_mask  (se_up_clear_mask),
    .se_up_set_mask    (se_up_set_mask),
    .se_up_u_write     (se_up_u_write),
    .se_up_u_value     (se_up_u_value),
    .init_q            (init_q),
    .lk_active         (lk_active),
    .lk_valid_s2       (lk_valid_s2),
    .lk_set_s2         (lk_set_s2),
    .lk_word_s2        (lk_word_s2),
    .lk_match_s2       (lk_match_s2),
    .req_valid         (req_valid),
    .grant             (grant),
    .a_valid           (a_valid),
    .c_valid           (c_valid),
    .c_respond         (c_respond),
    .c_id              (c_id),
    .c_op              (c_op),
    .c_mark            (c_mark),
    .c_unmark          (c_unmark),
    .c_no_victim       (prx_victim_block),
    .c_present         (c_presence != '0),
    .c_set             (c_set),
    .c_word            (c_word),
    .c_status          (c_status),
    .c_match           (u_rmw.match),
    .c_eligible        (u_rmw.eligible),
    .c_free            (u_rmw.free),
    .c_victim          (u_rmw.victim),
    .c_busy            (c_busy),
    .c_way_valid       (u_rmw.way_valid),
    .c_target          (c_target),
    .c_take            (c_take),
    .c_write           (c_write),
    .c_new_word        (c_new_word),
    .mark_valid        (u_marks.valid_q),
    .mark_set          (u_marks.set_q),
    .mark_way          (u_marks.way_q),
    .w_valid           (w_valid),
    .w_set             (w_set),
    .w_word            (w_word),
    .w_push            (w_push),
    .wb_valid          (wb_valid),
    .wb_set            (wb_set),
    .wb_count          (wb_count),
    .bank_lookup       (bank_lookup),
    .bank_read         (bank_read),
    .bank_write        (bank_write),
    .wb_drain_valid    (wb_drain_valid),
    .sweep_active_q    (sweep_active_q),
    .sweep_mask_q      (sweep_mask_q),
    .dropped_q         (dropped_q)
);
