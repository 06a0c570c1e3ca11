// Snoop engine checker

module mcb_snoop_engine_sva #(
    parameter integer NUM_LINKS = 1,
    parameter integer ENTRIES = 64,
    parameter integer RESERVED = 8,
    parameter integer TAKE_DEPTH = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         se_rsp_out_valid,
    input logic                         se_rsp_out_ready,
    input logic [                 24:0] se_rsp_out_payload,
    input logic                         se_dat_out_valid,
    input logic                         se_dat_out_ready,
    input logic [                537:0] se_dat_out_payload,
    input logic                         ltx_snp_valid,
    input logic                         ltx_snp_ready,
    input logic [                129:0] ltx_snp_payload,
    input logic [                  1:0] ltx_snp_link,
    input logic                         se_up_valid,
    input logic                         se_up_ready,
    input logic [                 47:0] se_up_addr,
    input logic [        NUM_LINKS-1:0] se_up_clear_mask,
    input logic                         proxy_fire,
    input logic [  $clog2(ENTRIES)-1:0] snp_idx,
    input logic                         se_snp_in_valid,
    input logic                         se_snp_in_ready,
    input logic                         fast_s3,
    input logic                         line_busy,
    input logic                         prx_cam_wb_home,
    input logic                         take_pass,
    input logic [        NUM_LINKS-1:0] take_senders,
    input logic                         flt_lk_hit,
    input logic [        NUM_LINKS-1:0] flt_lk_presence,
    input logic [        ENTRIES*4-1:0] ent_state,
    input logic [          ENTRIES-1:0] ent_local,
    input logic [    $clog2(ENTRIES):0] local_count_q,
    input logic [ $clog2(TAKE_DEPTH):0] take_count_q,
    input logic                         take_push,
    input logic                         take_pop,
    input logic                         se_done_valid,
    input logic                         fb_local,
    input logic                         local_fire,
    input logic [  $clog2(ENTRIES)-1:0] free_pick_idx,
    input logic                         s3_valid_q,
    input logic                         s3_local_q,
    input logic [  $clog2(ENTRIES)-1:0] s3_idx_q,
    input logic [       ENTRIES*42-1:0] ent_line,
    input logic                         snp_back_inv,
    input logic [                 41:0] snp_line,
    input logic                         flt_lk_pause,
    input logic                         fab_rsp_pause,
    input logic                         se_miss_valid,
    input logic                         fab_miss_room,
    input logic                         se_lk_valid,
    input logic                         pause_q,
    input logic                         retry_pick_valid,
    input logic                         retry_fire,
    input logic [  $clog2(ENTRIES)-1:0] retry_pick_idx,
    input logic [                 41:0] retry_line_q,
    input logic [          ENTRIES-1:0] ent_wake,
    input logic [                  3:0] dec_state,
    input logic [                  2:0] dec_hold_kind,
    input logic                         prx_busy_end_valid,
    input logic [                 41:0] prx_busy_end_line,
    input logic                         prx_release_valid,
    input logic [                 41:0] prx_release_line,
    input logic                         take_grant_other,
    input logic                         se_local_done_valid,
    input logic [                 41:0] se_local_done_line,
    input logic                         retire_pick_valid,
    input logic [  $clog2(ENTRIES)-1:0] retire_pick_idx,
    input logic [        NUM_LINKS-1:0] link_down,
    input logic                         lrx_rsp_valid,
    input logic [  $clog2(ENTRIES)-1:0] lrx_rsp_idx,
    input logic [                  1:0] lrx_rsp_link,
    input logic                         lrx_dat_fire,
    input logic [  $clog2(ENTRIES)-1:0] lrx_dat_idx,
    input logic [                  1:0] lrx_dat_link,
    input logic                         se_rsp_out_err,
    input logic [  $clog2(ENTRIES)-1:0] rsp_out_idx,
    input logic                         se_dat_out_err,
    input logic [  $clog2(ENTRIES)-1:0] dat_out_idx,
    input logic                         snd_load,
    input logic [        NUM_LINKS-1:0] snd_bit,
    input logic [                  1:0] cfg_socket_id,
    input logic                         snp_fwd,
    input logic [  $clog2(ENTRIES)-1:0] done_idx,
    input logic                         se_done_fwd_sent,
    input logic [                  1:0] se_done_fwd_socket,
    input logic                         se_done_dirty,
    input logic                         se_done_data_valid,
    input logic [ENTRIES*NUM_LINKS-1:0] ent_targets,
    input logic [ENTRIES*NUM_LINKS-1:0] ent_send_left,
    input logic [ENTRIES*NUM_LINKS-1:0] ent_fwd_from,
    input logic [  $clog2(ENTRIES)-1:0] send_pick_idx,
    input logic                         upd_load,
    input logic [  $clog2(ENTRIES)-1:0] upd_pick_idx,
    input logic                         rsp_load,
    input logic [  $clog2(ENTRIES)-1:0] rsp_pick_idx,
    input logic                         fin_load,
    input logic [  $clog2(ENTRIES)-1:0] fin_pick_idx,
    input logic [  $clog2(ENTRIES)-1:0] up_idx_q
);

  localparam int LocalMax = ENTRIES - RESERVED;
  localparam logic [3:0] StFree = 4'd0;
  localparam logic [3:0] StHold = 4'd2;
  localparam logic [3:0] StOut = 4'd4;
  localparam logic [3:0] StUpdate = 4'd5;
  localparam logic [3:0] StUpdBusy = 4'd6;
  localparam logic [3:0] StAnsRsp = 4'd7;
  localparam logic [3:0] StAnsDat = 4'd8;
  localparam logic [3:0] StDone = 4'd9;
  localparam logic [3:0] StSending = 4'd10;
  localparam logic [3:0] StRetire = 4'd11;
  localparam logic [2:0] HoldBusy = 3'd0;
  localparam logic [2:0] HoldTake = 3'd4;
  localparam logic [2:0] HoldWrite = 3'd5;

  // A woken snoop reaches the pipeline within this many cycles that are not filter pauses:
  // one to load the retry pick, then two for each woken entry ahead of it
  localparam int RetryBound = 2 * ENTRIES + 1;

  // Start checking after the first reset
  logic seen;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .checking  (seen)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Mark local snoops whose lookup found neither the line busy nor a WriteBack with the home
  logic [ENTRIES-1:0] passed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      if (s3_valid_q && s3_local_q && !line_busy && !prx_cam_wb_home) passed_q[s3_idx_q] <= 1'b1;
      if (local_fire) passed_q[free_pick_idx] <= 1'b0;
    end
  end

  // Find such a snoop of the line a SnpBackInv is for
  logic blocker;
  always_comb begin
    blocker = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (passed_q[e] && ent_local[e] && ent_state[e*4+:4] != StFree &&
          ent_line[e*42+:42] == snp_line)
        blocker = 1'b1;
    end
  end

  // Collect the presence that filter updates cleared on each entry's line since it was allocated
  logic [ENTRIES-1:0][NUM_LINKS-1:0] cleared_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (se_up_valid && se_up_ready && ent_state[e*4+:4] != StFree &&
            ent_line[e*42+:42] == se_up_addr[47:6])
          cleared_q[e] <= cleared_q[e] | se_up_clear_mask;
      end
      if (local_fire || proxy_fire) cleared_q[free_pick_idx] <= '0;
    end
  end

  logic [NUM_LINKS-1:0] snp_link_bit;
  assign snp_link_bit = NUM_LINKS'(1) << ltx_snp_link;

  // Follow the snoops each entry has out on every link, and mark local snoops that lost one
  logic [NUM_LINKS-1:0] down_seen_q;
  logic [ENTRIES-1:0][NUM_LINKS-1:0] out_q;
  logic [ENTRIES-1:0] must_err_q;
  logic [NUM_LINKS-1:0] rsp_link_bit;
  logic [NUM_LINKS-1:0] dat_link_bit;
  assign rsp_link_bit = NUM_LINKS'(1) << lrx_rsp_link;
  assign dat_link_bit = NUM_LINKS'(1) << lrx_dat_link;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_seen_q <= '0;
      out_q <= '0;
      must_err_q <= '0;
    end else begin
      down_seen_q <= link_down;
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_local[e] && (out_q[e] & down_seen_q) != '0) must_err_q[e] <= 1'b1;
      end
      if (ltx_snp_valid && ltx_snp_ready) out_q[snp_idx] <= out_q[snp_idx] | snp_link_bit;
      if (lrx_rsp_valid) out_q[lrx_rsp_idx] <= out_q[lrx_rsp_idx] & ~rsp_link_bit;
      if (lrx_dat_fire) out_q[lrx_dat_idx] <= out_q[lrx_dat_idx] & ~dat_link_bit;
      if (local_fire || proxy_fire) begin
        out_q[free_pick_idx] <= '0;
        must_err_q[free_pick_idx] <= 1'b0;
      end
    end
  end

  // Follow each remote phase's forwarding snoop until its answer, and mark the phases whose
  // forwarder was lost before answering
  logic [ENTRIES-1:0][NUM_LINKS-1:0] fwd_out_q;
  logic [ENTRIES-1:0] fwd_lost_q;
  logic [ENTRIES-1:0][1:0] fwd_lost_link_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_out_q <= '0;
      fwd_lost_q <= '0;
      fwd_lost_link_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int l = 0; l < NUM_LINKS; l++) begin
          if (fwd_out_q[e][l] && down_seen_q[l]) begin
            fwd_lost_q[e] <= 1'b1;
            fwd_lost_link_q[e] <= 2'(l);
          end
          if (ltx_snp_valid && ltx_snp_ready && snp_fwd && int'(snp_idx) == e &&
              int'(ltx_snp_link) == l)
            fwd_out_q[e][l] <= 1'b1;
          else if (!down_seen_q[l] &&
                   ((lrx_rsp_valid && int'(lrx_rsp_idx) == e && int'(lrx_rsp_link) == l) ||
                    (lrx_dat_fire && int'(lrx_dat_idx) == e && int'(lrx_dat_link) == l)))
            fwd_out_q[e][l] <= 1'b0;
        end
      end
      if (local_fire || proxy_fire) begin
        fwd_out_q[free_pick_idx] <= '0;
        fwd_lost_q[free_pick_idx] <= 1'b0;
      end
    end
  end

  function automatic logic [1:0] link_socket(input logic [1:0] link, input logic [1:0] self);
    return (link < self) ? link : link + 2'd1;
  endfunction

  // Count live local entries
  int local_live;
  always_comb begin
    local_live = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_local[e] && ent_state[e*4+:4] != StFree) local_live++;
    end
  end

  // Follow the hold reason of every entry, and how long a woken entry waits for its retry
  logic [ENTRIES-1:0][2:0] kind_q;
  int waited_q[ENTRIES];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= '0;
      for (int e = 0; e < ENTRIES; e++) waited_q[e] <= 0;
    end else begin
      if (s3_valid_q && dec_state == StHold) kind_q[s3_idx_q] <= dec_hold_kind;
      for (int e = 0; e < ENTRIES; e++) begin
        if (!(ent_state[e*4+:4] == StHold && ent_wake[e])) waited_q[e] <= 0;
        else if (!pause_q) waited_q[e] <= waited_q[e] + 1;
      end
    end
  end

  // Held entries that an event or decision in this cycle must wake
  logic [ENTRIES-1:0] busy_wake_due;
  logic [ENTRIES-1:0] take_wake_due;
  logic [ENTRIES-1:0] release_wake_due;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic deciding;
      logic held;
      deciding = s3_valid_q && int'(s3_idx_q) == e && dec_state == StHold;
      held = ent_state[e*4+:4] == StHold && !deciding;
      busy_wake_due[e] = prx_busy_end_valid && ent_line[e*42+:42] == prx_busy_end_line &&
          ((held && kind_q[e] == HoldBusy) || (deciding && dec_hold_kind == HoldBusy));
      take_wake_due[e] = take_pop &&
          ((held && kind_q[e] == HoldTake) || (deciding && dec_hold_kind == HoldTake));
      release_wake_due[e] = prx_release_valid && ent_line[e*42+:42] == prx_release_line &&
          ((held && kind_q[e] == HoldWrite) || (deciding && dec_hold_kind == HoldWrite));
    end
  end

  // Hold outputs until taken
  a_rsp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_rsp_out_valid && !se_rsp_out_ready |=> se_rsp_out_valid && $stable(
      se_rsp_out_payload
  ));
  a_dat_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_dat_out_valid && !se_dat_out_ready |=> se_dat_out_valid && $stable(
      se_dat_out_payload
  ));
  a_snp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && ltx_snp_valid && !ltx_snp_ready |=> ltx_snp_valid && $stable(
      ltx_snp_payload
  ));
  a_up_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seen && se_up_valid && !se_up_ready |=> se_up_valid && $stable(
      se_up_addr
  ));

  // Snoops go only to links the build has
  a_snp_link :
  assert property (@(posedge clk) disable iff (!rst_n) seen && ltx_snp_valid |-> int'(ltx_snp_link) < NUM_LINKS);

  // Local-home snoops never hold the reserved entries
  a_local_count :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> int'(local_count_q) == local_live);
  a_local_max :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> local_live <= LocalMax);
  a_snp_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_snp_in_valid && se_snp_in_ready |-> local_live < LocalMax);

  // The fast answer needs a filter miss and no hold
  a_fast_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && fast_s3 && !passed_q[s3_idx_q] |-> !line_busy && !prx_cam_wb_home && !(flt_lk_hit && (flt_lk_presence != '0)));

  // A SnpBackInv never overtakes a local snoop of its line that was in the table first
  a_back_inv_after_local :
  assert property (@(posedge clk) disable iff (!rst_n) seen && ltx_snp_valid && snp_back_inv |-> !blocker);

  // A SnpBackInv never goes to a socket whose presence was cleared after it was queued
  a_back_inv_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && ltx_snp_valid && snp_back_inv |-> (cleared_q[snp_idx] & snp_link_bit) == '0);

  // At most one present sender has an unpresented WriteBack of the line, so the pick by link
  // number is exact
  a_take_one_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && s3_valid_q && s3_local_q && take_pass |-> $onehot0(take_senders));

  // Taken WriteBacks stay within their queue
  // A taken WriteBack leaves no other present socket that owes a CompAck unsnooped
  a_take_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) seen && take_push |-> !take_grant_other);

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && take_push && !take_pop |-> int'(take_count_q) < TAKE_DEPTH);

  // No filter lookup in the cycle after a pause, and no die snoop taken into one
  a_lk_pause :
  assert property (@(posedge clk) disable iff (!rst_n) seen && flt_lk_pause |=> !se_lk_valid);
  a_snp_ready_pause :
  assert property (@(posedge clk) disable iff (!rst_n) seen && flt_lk_pause |=> !se_snp_in_ready);

  // The same for a pause asked by the fabric port, and miss answers only into room
  a_lk_rsp_pause :
  assert property (@(posedge clk) disable iff (!rst_n) seen && fab_rsp_pause |=> !se_lk_valid && !se_snp_in_ready);
  a_miss_room :
  assert property (@(posedge clk) disable iff (!rst_n) seen && se_miss_valid |-> fab_miss_room);

  // A retry waiting behind an allocation takes the next cycle, unless the filter pauses
  a_retry_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && retry_pick_valid && !retry_fire && !pause_q |=> retry_fire || pause_q);

  // Releasing events wake their held snoops within two cycles, also in the decision cycle
  for (genvar e = 0; e < ENTRIES; e++) begin : g_wake
    a_busy_end_wake :
    assert property (@(posedge clk) disable iff (!rst_n)
        seen && busy_wake_due[e] |-> ##2 (ent_wake[e] || ent_state[e*4+:4] != StHold));
    a_take_wake :
    assert property (@(posedge clk) disable iff (!rst_n)
        seen && take_wake_due[e] |=> ent_wake[e] || ent_state[e*4+:4] != StHold);
    a_release_wake :
    assert property (@(posedge clk) disable iff (!rst_n)
        seen && release_wake_due[e] |-> ##2 (ent_wake[e] || ent_state[e*4+:4] != StHold));
    a_retry_bound :
    assert property (@(posedge clk) disable iff (!rst_n) seen |-> waited_q[e] <= RetryBound);
  end

  // Each local snoop is announced as it leaves the table
  logic [41:0] retire_line;
  assign retire_line = ent_line[retire_pick_idx*42+:42];
  a_local_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && retire_pick_valid |=> se_local_done_valid &&
      se_local_done_line == $past(retire_line) &&
      ent_state[$past(retire_pick_idx)*4+:4] == StFree);

  // A local snoop that lost a socket it had snooped is answered with err, and err needs a lost link
  a_down_rsp_err :
  assert property (@(posedge clk) disable iff (!rst_n) seen && se_rsp_out_valid && must_err_q[rsp_out_idx] |-> se_rsp_out_err);
  a_down_dat_err :
  assert property (@(posedge clk) disable iff (!rst_n) seen && se_dat_out_valid && must_err_q[dat_out_idx] |-> se_dat_out_err);
  a_err_needs_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && (se_rsp_out_valid && se_rsp_out_err || se_dat_out_valid && se_dat_out_err) |-> down_seen_q != '0);

  // No snoop is loaded for a lost socket
  a_down_no_send :
  assert property (@(posedge clk) disable iff (!rst_n) seen && snd_load |-> (snd_bit & down_seen_q) == '0);

  // A snoop is loaded for exactly one link, which its entry still has to snoop
  a_send_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && snd_load |-> $onehot(snd_bit) &&
      (snd_bit & ~ent_targets[send_pick_idx*NUM_LINKS+:NUM_LINKS]) == '0 &&
      (snd_bit & ~ent_send_left[send_pick_idx*NUM_LINKS+:NUM_LINKS]) == '0);

  // Every pick is loaded only while its entry still asks for it
  a_send_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && snd_load |-> ent_state[send_pick_idx*4+:4] == StOut &&
      ent_send_left[send_pick_idx*NUM_LINKS+:NUM_LINKS] != '0);
  a_free_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && (local_fire || proxy_fire) |-> ent_state[free_pick_idx*4+:4] == StFree);
  a_retry_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && retry_fire |-> ent_state[retry_pick_idx*4+:4] == StHold && ent_wake[retry_pick_idx]);
  a_upd_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && upd_load |-> ent_state[upd_pick_idx*4+:4] == StUpdate);
  a_rsp_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && rsp_load |-> ent_state[rsp_pick_idx*4+:4] == StAnsRsp);
  a_fin_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && fin_load |-> ent_state[fin_pick_idx*4+:4] inside {StAnsDat, StDone});
  a_retire_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && retire_pick_valid |-> ent_state[retire_pick_idx*4+:4] == StRetire);

  // An entry stays in the table while its message waits in an output register. A snoop for a
  // lost socket is dropped by its link, so its entry may finish first.
  a_snp_out_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && ltx_snp_valid && (down_seen_q & snp_link_bit) == '0 |->
      ent_state[snp_idx*4+:4] == StOut &&
      (ent_targets[snp_idx*NUM_LINKS+:NUM_LINKS] & snp_link_bit) != '0);
  a_up_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_up_valid |-> ent_state[up_idx_q*4+:4] == StUpdBusy);
  a_rsp_out_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_rsp_out_valid |-> ent_state[rsp_out_idx*4+:4] == StSending);
  a_dat_out_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_dat_out_valid |-> ent_state[dat_out_idx*4+:4] == StSending);
  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_done_valid |-> ent_state[done_idx*4+:4] == StSending);

  // The forwarder's socket is decoded from one link only
  a_done_fwd_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_done_valid && se_done_fwd_sent |->
      $onehot(ent_fwd_from[done_idx*NUM_LINKS+:NUM_LINKS]));

  // The registered retry line is the held pick's line
  a_retry_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && retry_pick_valid |-> retry_line_q == ent_line[retry_pick_idx*42+:42]);

  // A remote phase whose forwarder was lost before answering ends as forwarded by that socket,
  // with dirty data, so it never runs a home phase. Dirty data that reached the home from another
  // socket goes to the requester instead.
  a_lost_forwarder_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && se_done_valid && fwd_lost_q[done_idx] |->
      (se_done_data_valid ? !se_done_fwd_sent : (se_done_fwd_sent && se_done_dirty &&
      (se_done_fwd_socket == link_socket(fwd_lost_link_q[done_idx], cfg_socket_id)))));

  // Completions are for proxy requests only
  a_done_proxy :
  assert property (@(posedge clk) disable iff (!rst_n) seen && se_done_valid |-> !fb_local);

endmodule

bind mcb_snoop_engine mcb_snoop_engine_sva #(
    .NUM_LINKS(NUM_LINKS),
    .ENTRIES(ENTRIES),
    .RESERVED(RESERVED),
    .TAKE_DEPTH(TAKE_DEPTH)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .se_rsp_out_valid(se_rsp_out_valid),
    .se_rsp_out_ready(se_rsp_out_ready),
    .se_rsp_out_payload({
      se_rsp_out_opcode, se_rsp_out_txnid, se_rsp_out_dbid, se_rsp_out_state, se_rsp_out_err
    }),
    .se_dat_out_valid(se_dat_out_valid),
    .se_dat_out_ready(se_dat_out_ready),
    .se_dat_out_payload({
      se_dat_out_opcode,
      se_dat_out_txnid,
      se_dat_out_dbid,
      se_dat_out_state,
      se_dat_out_dirty,
      se_dat_out_err,
      se_dat_out_data
    }),
    .ltx_snp_valid(ltx_snp_valid),
    .ltx_snp_ready(ltx_snp_ready),
    .ltx_snp_payload({ltx_snp_hdr, ltx_snp_link}),
    .ltx_snp_link(ltx_snp_link),
    .se_up_valid(se_up_valid),
    .se_up_ready(se_up_ready),
    .se_up_addr(se_up_addr),
    .se_up_clear_mask(se_up_clear_mask),
    .proxy_fire(proxy_fire),
    .snp_idx(ltx_snp_hdr[MCB_HDR_TXNID_LSB+:$clog2(ENTRIES)]),
    .se_snp_in_valid(se_snp_in_valid),
    .se_snp_in_ready(se_snp_in_ready),
    .fast_s3(fast_s3),
    .line_busy(busy_s3),
    .prx_cam_wb_home(prx_cam_wb_home),
    .take_pass(pass_s3),
    .take_senders(wb_present_s3),
    .flt_lk_hit(flt_lk_hit),
    .flt_lk_presence(flt_lk_presence),
    .ent_state(ent_state),
    .ent_local(ent_local),
    .local_count_q(local_count_q),
    .take_count_q(take_count_q),
    .take_push(take_push),
    .take_pop(take_pop),
    .se_done_valid(se_done_valid),
    .fb_local(ent_local[fb_idx_q]),
    .local_fire(local_fire),
    .free_pick_idx(free_pick_idx),
    .s3_valid_q(s3_valid_q),
    .s3_local_q(s3_local_q),
    .s3_idx_q(s3_idx_q),
    .ent_line(ent_line),
    .snp_back_inv(ltx_snp_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W] == MCB_LOP_SNP_BACK_INV),
    .snp_line(ltx_snp_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:MCB_LINE_ADDR_W]),
    .flt_lk_pause(flt_lk_pause),
    .fab_rsp_pause(fab_rsp_pause),
    .se_miss_valid(se_miss_valid),
    .fab_miss_room(fab_miss_room),
    .se_lk_valid(se_lk_valid),
    .pause_q(pause_q),
    .retry_pick_valid(retry_pick_valid),
    .retry_fire(retry_fire),
    .retry_pick_idx(retry_pick_idx),
    .retry_line_q(retry_line_q),
    .ent_wake(ent_wake),
    .dec_state(dec_state),
    .dec_hold_kind(dec_hold_kind),
    .prx_busy_end_valid(prx_busy_end_valid),
    .prx_busy_end_line(prx_busy_end_addr[47:6]),
    .prx_release_valid(prx_release_valid),
    .prx_release_line(prx_release_addr[47:6]),
    .take_grant_other(grant_other_s3),
    .se_local_done_valid(se_local_done_valid),
    .se_local_done_line(se_local_done_addr[47:6]),
    .retire_pick_valid(retire_pick_valid),
    .retire_pick_idx(retire_pick_idx),
    .link_down(link_down),
    .lrx_rsp_valid(lrx_rsp_valid),
    .lrx_rsp_idx(lrx_rsp_hdr[MCB_HDR_TXNID_LSB+:$clog2(ENTRIES)]),
    .lrx_rsp_link(lrx_rsp_link),
    .lrx_dat_fire(lrx_dat_valid && lrx_dat_ready),
    .lrx_dat_idx(lrx_dat_hdr[MCB_HDR_TXNID_LSB+:$clog2(ENTRIES)]),
    .lrx_dat_link(lrx_dat_link),
    .se_rsp_out_err(se_rsp_out_err),
    .rsp_out_idx(r_idx_q),
    .se_dat_out_err(se_dat_out_err),
    .dat_out_idx(d_idx_q),
    .snd_load(snd_load),
    .snd_bit(snd_bit),
    .cfg_socket_id(cfg_socket_id),
    .snp_fwd(ltx_snp_hdr[MCB_HDR_FWD_BIT]),
    .done_idx(fb_idx_q),
    .se_done_fwd_sent(se_done_fwd_sent),
    .se_done_fwd_socket(se_done_fwd_socket),
    .se_done_dirty(se_done_dirty),
    .se_done_data_valid(se_done_data_valid),
    .ent_targets(ent_targets),
    .ent_send_left(ent_send_left),
    .ent_fwd_from(ent_fwd_from),
    .send_pick_idx(send_pick_idx),
    .upd_load(upd_load),
    .upd_pick_idx(upd_pick_idx),
    .rsp_load(rsp_load),
    .rsp_pick_idx(rsp_pick_idx),
    .fin_load(fin_load),
    .fin_pick_idx(fin_pick_idx),
    .up_idx_q(up_idx_q)
);
