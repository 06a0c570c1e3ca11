// Remote-sharer filter checkers

module mcb_filter_sva #(
    parameter int SETS = 4096,
    parameter int WAYS = 16,
    parameter int PRESENCE_W = 1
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
    input logic flt_rsp_valid,
    input logic [7:0] flt_rsp_tag,
    input logic [1:0] flt_rsp_status,
    input logic se_lk_valid,
    input logic se_up_valid,
    input logic se_up_ready,
    input logic [47:0] se_up_addr,
    input logic [PRESENCE_W-1:0] se_up_clear_mask,
    input logic [PRESENCE_W-1:0] se_up_set_mask,
    input logic se_up_u_write,
    input logic se_up_u_value,
    input logic init_q,
    input logic lk_active,
    input logic lk_valid_s1,
    input logic [WAYS-1:0] lk_match_s1,
    input logic issue_valid,
    input logic c_valid,
    input logic [1:0] c_op,
    input logic [$clog2(SETS)-1:0] c_set,
    input logic [1:0] c_status,
    input logic [WAYS-1:0] c_match,
    input logic [WAYS-1:0] c_eligible,
    input logic [WAYS-1:0] c_free,
    input logic [WAYS-1:0] c_victim,
    input logic w_valid,
    input logic [$clog2(SETS)-1:0] w_set,
    // The tree bits of a written set are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WAYS*(3+PRESENCE_W+((PRESENCE_W>1)?1 : 0)+48-6-$clog2(SETS))+WAYS-2:0] w_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic w_push,
    input logic [3:0] wb_valid,
    input logic [4*$clog2(SETS)-1:0] wb_set,
    input logic [2:0] wb_count,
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
  localparam int TagLsb = 3 + PRESENCE_W + UseU;
  localparam int EntryW = TagLsb + TagW;
  localparam int WbDepth = 4;
  localparam logic [1:0] OpAlloc = 2'd0;
  localparam logic [1:0] StatusVictim = 2'd2;
  localparam logic [1:0] StatusRetry = 2'd3;

  // Check from the first edge after reset release. Using a flop keeps rst_n asynchronous only.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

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
        flt_req_u_value
      }
  ));
  a_req_op :
  assert property (@(posedge clk) disable iff (!checking) flt_req_valid |-> flt_req_op != 2'd3);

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

  // Every accepted proxy request is answered exactly two cycles later, with its tag
  a_rsp_after_req :
  assert property (@(posedge clk) disable iff (!checking) req_fire |-> ##2 flt_rsp_valid);
  a_rsp_tag :
  assert property (@(posedge clk) disable iff (!checking) req_fire |-> ##2 flt_rsp_tag == $past(
      flt_req_tag, 2
  ));
  a_rsp_update_status :
  assert property (@(posedge clk) disable iff (!checking) req_fire && flt_req_op != OpAlloc |-> ##2
      flt_rsp_status <= 2'd1);
  a_rsp_only_after_req :
  assert property (@(posedge clk) disable iff (!checking) flt_rsp_valid |-> $past(req_fire, 2));

  // A lookup always gets its bank, and each bank takes one access per cycle
  a_lookup_bank :
  assert property (@(posedge clk) disable iff (!checking) lk_active |-> $onehot(bank_lookup));
  a_lookup_result :
  assert property (@(posedge clk) disable iff (!checking) se_lk_valid && !init_q |=> lk_valid_s1);

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      a_one_access :
      assert property (@(posedge clk) disable iff (!checking) $onehot0(
          {bank_lookup[bank], bank_read[bank], bank_write[bank], wb_drain_valid[bank]}
      ));
    end
  endgenerate

  // One read-modify-write issued per cycle
  a_issue_one :
  assert property (@(posedge clk) disable iff (!checking) $onehot0({flt_req_ready, se_up_ready}));
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!checking) flt_req_ready |-> issue_valid);

  // The write buffer keeps room for every write in flight
  a_wb_room :
  assert property (@(posedge clk) disable iff (!checking)
      32'(wb_count) + 32'(c_valid) + 32'(w_valid) <= WbDepth);
  a_wb_push_room :
  assert property (@(posedge clk) disable iff (!checking) w_push |-> wb_count < 3'(WbDepth));
  a_wb_count :
  assert property (@(posedge clk) disable iff (!checking) wb_count == 3'($countones(wb_valid)));

  // At most one write in flight per set
  a_set_c_w :
  assert property (@(posedge clk) disable iff (!checking) c_valid && w_valid |-> c_set != w_set);

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < WbDepth; slot = slot + 1) begin : g_slot
      wire [SetW-1:0] set = wb_set[slot*SetW+:SetW];
      a_set_c_wb :
      assert property (@(posedge clk) disable iff (!checking)
          c_valid && wb_valid[slot] |-> c_set != set);
      a_set_w_wb :
      assert property (@(posedge clk) disable iff (!checking)
          w_valid && wb_valid[slot] |-> w_set != set);
      for (other = slot + 1; other < WbDepth; other = other + 1) begin : g_other
        a_set_wb_wb :
        assert property (@(posedge clk) disable iff (!checking)
            wb_valid[slot] && wb_valid[other] |-> set != wb_set[other*SetW+:SetW]);
      end
    end
  endgenerate

  // One way per line in every set read and every lookup
  a_one_match :
  assert property (@(posedge clk) disable iff (!checking) c_valid |-> $onehot0(c_match));
  a_one_lookup_match :
  assert property (@(posedge clk) disable iff (!checking) lk_valid_s1 |-> $onehot0(lk_match_s1));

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
      c_eligible == '0 && c_free == '0 && c_match == '0);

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

  // A sweep clears only dropped links
  a_sweep_mask :
  assert property (@(posedge clk) disable iff (!checking)
      sweep_active_q |-> (sweep_mask_q & ~dropped_q) == '0);

endmodule

bind mcb_filter mcb_filter_sva #(
    .SETS(SETS),
    .WAYS(WAYS),
    .PRESENCE_W(PRESENCE_W)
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
    .flt_rsp_valid     (flt_rsp_valid),
    .flt_rsp_tag       (flt_rsp_tag),
    .flt_rsp_status    (flt_rsp_status),
    .se_lk_valid       (se_lk_valid),
    .se_up_valid       (se_up_valid),
    .se_up_ready       (se_up_ready),
    .se_up_addr        (se_up_addr),
    .se_up_clear_mask  (se_up_clear_mask),
    .se_up_set_mask    (se_up_set_mask),
    .se_up_u_write     (se_up_u_write),
    .se_up_u_value     (se_up_u_value),
    .init_q            (init_q),
    .lk_active         (lk_active),
    .lk_valid_s1       (lk_valid_s1),
    .lk_match_s1       (lk_match_s1),
    .issue_valid       (issue_valid),
    .c_valid           (c_valid),
    .c_op              (c_op),
    .c_set             (c_set),
    .c_status          (c_status),
    .c_match           (u_rmw.match),
    .c_eligible        (u_rmw.eligible),
    .c_free            (u_rmw.free),
    .c_victim          (u_rmw.victim),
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
