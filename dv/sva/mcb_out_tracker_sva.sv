// Outbound tracker checker

// Properties are disabled during the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */
module mcb_out_tracker_sva #(
    parameter integer NUM_LINKS    = 1,
    parameter integer ENTRIES      = 128,
    parameter integer RSNP_ENTRIES = 64,
    parameter integer WAIT_ENTRIES = 32,
    parameter integer WAIT_W       = $clog2(WAIT_ENTRIES + 1),
    parameter integer TOTAL        = NUM_LINKS * RSNP_ENTRIES
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LINKS-1:0] link_up,
    input logic [NUM_LINKS-1:0] link_down,

    // Share of entries for a link not yet UP or DOWN
    input logic [       NUM_LINKS-1:0] link_full,
    input logic [NUM_LINKS*WAIT_W-1:0] wait_count,

    // Handshakes
    input logic         trk_req_valid,
    input logic         trk_req_ready,
    input logic [ 41:0] alloc_line,
    input logic         line_hit,
    input logic         line_wb,
    input logic         store_full,
    input logic         store_fire,
    input logic [NUM_LINKS-1:0] ltx_req_valid,
    input logic [NUM_LINKS-1:0] ltx_req_ready,
    input logic [NUM_LINKS*128-1:0] ltx_req_hdr,
    input logic [NUM_LINKS*512-1:0] ltx_req_data,
    input logic         ltx_rsp_valid,
    input logic         ltx_rsp_ready,
    input logic [129:0] ltx_rsp_payload,
    input logic         ltx_dat_valid,
    input logic         ltx_dat_ready,
    input logic [641:0] ltx_dat_payload,
    input logic         trk_rsp_out_valid,
    input logic         trk_rsp_out_ready,
    input logic [ 24:0] trk_rsp_out_payload,
    input logic         trk_dat_out_valid,
    input logic         trk_dat_out_ready,
    input logic [537:0] trk_dat_out_payload,
    input logic         trk_snp_out_valid,
    input logic         trk_snp_out_ready,
    input logic [ 59:0] trk_snp_out_payload,

    // Entry table
    input logic [        ENTRIES-1:0] ent_valid,
    input logic [     ENTRIES*42-1:0] ent_line,
    input logic [        ENTRIES-1:0] ent_data,
    input logic [        ENTRIES-1:0] ent_comp,
    input logic [        ENTRIES-1:0] ent_fwd,
    input logic                       ack_retire,
    input logic                       comp_same,
    input logic [$clog2(ENTRIES)-1:0] ack_idx,
    input logic [        ENTRIES-1:0] ent_ack,
    input logic [        ENTRIES-1:0] ent_wd,
    input logic [        ENTRIES-1:0] ent_wb,
    input logic                       free_valid,
    input logic [$clog2(ENTRIES)-1:0] free_idx,
    input logic [        ENTRIES-1:0] free_request,
    input logic                       alloc_fire,
    input logic                       wd_fire,
    input logic                       wd_given,
    input logic [$clog2(ENTRIES)-1:0] wd_idx,
    input logic [      ENTRIES*2-1:0] ent_link,
    input logic [        ENTRIES-1:0] ent_sent,
    input logic                       sent_valid,
    input logic [$clog2(ENTRIES)-1:0] sent_idx,
    input logic                       send_push,
    input logic [                1:0] send_link,
    input logic [      NUM_LINKS-1:0] send_room,
    input logic                       ram_ce,
    input logic                       ram_we,
    input logic                       wb_rd_grant,
    input logic                       lb_rd_grant,
    input logic [$clog2(ENTRIES)-1:0] lb_rd_idx,
    input logic                       lb_pick_waiting,
    input logic [          TOTAL-1:0] rs_ans_lb,
    input logic [$clog2(ENTRIES)-1:0] rs_wait        [TOTAL],
    input logic [        ENTRIES-1:0] ent_answered,
    input logic                       comp_wbev,
    input logic [        ENTRIES-1:0] ent_given,
    input logic                       alloc_given,
    input logic                       die_comp_valid,
    input logic [                9:0] die_comp_dbid,

    // Link answers and link-down completion
    input logic [        ENTRIES-1:0] ent_read,
    input logic [NUM_LINKS-1:0] issue_sent,
    input logic [NUM_LINKS*$clog2(ENTRIES)-1:0] issue_idx,
    input logic                       ldat_fire,
    input logic                       ldat_stray,
    input logic [$clog2(ENTRIES)-1:0] ldat_idx,
    input logic [                1:0] lrx_dat_link,
    input logic                       comp_read,
    input logic                       comp_lost,
    input logic [$clog2(ENTRIES)-1:0] lrsp_idx,
    input logic [                1:0] comp_fwd_link,
    input logic                       down_take,
    input logic [$clog2(ENTRIES)-1:0] down_idx,

    // Remote-snoop table
    input logic                 lrx_snp_valid,
    input logic                 lrx_snp_ready,
    input logic [NUM_LINKS-1:0] snp_credit_free
);

  // Shared include files define more names than one checker uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EW = $clog2(ENTRIES);

  // Look for two live entries of one line
  function automatic logic line_twice(input logic [ENTRIES-1:0] valid,
                                      input logic [ENTRIES*42-1:0] line);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid[i] && valid[j] && (line[i*42+:42] == line[j*42+:42])) found = 1'b1;
      end
    end
    return found;
  endfunction

  // Look for a live entry of one line
  function automatic logic line_live(input logic [ENTRIES-1:0] valid,
                                     input logic [ENTRIES*42-1:0] line, input logic [41:0] want);
    logic found;
    found = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid[i] && (line[i*42+:42] == want)) found = 1'b1;
    end
    return found;
  endfunction

  // Line buffer answers since each entry's allocation
  logic [ENTRIES-1:0] answered_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_seen <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && (int'(free_idx) == e)) answered_seen[e] <= 1'b0;
        else if (lb_rd_grant && (int'(lb_rd_idx) == e)) answered_seen[e] <= 1'b1;
      end
    end
  end

  // Data given away since each entry's allocation, by the buffer, the home's Comp or the die
  logic [ENTRIES-1:0] given_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_seen <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && (int'(free_idx) == e)) given_seen[e] <= alloc_given;
        else if ((lb_rd_grant && (int'(lb_rd_idx) == e)) || (comp_wbev && (int'(lrsp_idx) == e)) ||
                 (wd_given && (int'(wd_idx) == e)) || ent_given[e])
          given_seen[e] <= 1'b1;
      end
    end
  end

  // WriteBacks completed from a given beat, and whether their link was DOWN then
  logic [ENTRIES-1:0] local_done;
  logic [ENTRIES-1:0] local_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_done <= '0;
      local_down <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && (int'(free_idx) == e)) begin
          local_done[e] <= 1'b0;
          local_down[e] <= 1'b0;
        end else if (wd_given && (int'(wd_idx) == e)) begin
          local_done[e] <= 1'b1;
          local_down[e] <= link_down[int'(ent_link[e*2+:2])%NUM_LINKS];
        end
      end
    end
  end

  // Comps the die has taken since each entry's allocation
  logic [ENTRIES-1:0] die_comp_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_comp_seen <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && (int'(free_idx) == e)) die_comp_seen[e] <= 1'b0;
        else if (die_comp_valid && (int'(die_comp_dbid) == e)) die_comp_seen[e] <= 1'b1;
      end
    end
  end

  // CompData that can still arrive for each entry. A read sent while its link was up is owed
  // its data until the data arrives, or until every link that could carry it is DOWN: the
  // forwarder's link named by the home's Comp, or before the Comp every link.
  logic [ENTRIES-1:0] owed;
  logic [ENTRIES-1:0] comp_seen;
  logic [ENTRIES-1:0] lost_seen;
  logic [        1:0] fwd_link_seen[ENTRIES];

  // Whether any link's issue queue sends this entry's request
  function automatic logic issue_sent_to(input logic [NUM_LINKS-1:0] sent,
                                         input logic [NUM_LINKS*$clog2(ENTRIES)-1:0] idx,
                                         input int entry);
    logic found;
    found = 1'b0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (sent[l] && (int'(idx[l*$clog2(ENTRIES)+:$clog2(ENTRIES)]) == entry)) found = 1'b1;
    end
    return found;
  endfunction

  // Whether a link of this build is DOWN
  function automatic logic is_down(input logic [NUM_LINKS-1:0] down, input logic [1:0] link);
    logic found;
    found = 1'b0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (down[l] && (link == 2'(l))) found = 1'b1;
    end
    return found;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      comp_seen <= '0;
      lost_seen <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && (int'(free_idx) == e)) begin
          comp_seen[e] <= 1'b0;
          lost_seen[e] <= 1'b0;
        end else if (comp_read && (int'(lrsp_idx) == e)) begin
          comp_seen[e] <= 1'b1;
          lost_seen[e] <= comp_lost;
          fwd_link_seen[e] <= comp_fwd_link;
        end
        if (issue_sent_to(issue_sent, issue_idx, e) && ent_read[e]) begin
          owed[e] <= 1'b1;
        end else if ((ldat_fire || ldat_stray) && (int'(ldat_idx) == e)) begin
          owed[e] <= 1'b0;
        end else if (comp_seen[e] ? is_down(link_down, fwd_link_seen[e]) : (&link_down)) begin
          owed[e] <= 1'b0;
        end
      end
    end
  end

  // Never reuse an entry while a CompData for it can still arrive
  a_no_reuse_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !owed[free_idx]);

  // After the home's Comp, take data only from the named forwarder, and complete by link-down
  // only when that forwarder's link is DOWN or the Comp marked the forwarder lost
  a_fwd_data_from_named_socket :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldat_fire && comp_seen[ldat_idx] |-> lrx_dat_link == fwd_link_seen[ldat_idx]);
  a_comp_read_down_by_forwarder :
  assert property (@(posedge clk) disable iff (!rst_n)
      down_take && ent_read[down_idx] && comp_seen[down_idx] && !ent_data[down_idx] |->
      is_down(link_down, fwd_link_seen[down_idx]) || lost_seen[down_idx]);

  // Hold link and die outputs until taken
  generate
    for (genvar k = 0; k < NUM_LINKS; k++) begin : g_req_hold
      a_ltx_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ltx_req_valid[k] && !ltx_req_ready[k] |=> ltx_req_valid[k] &&
          $stable(ltx_req_hdr[k*128+:128]) && $stable(ltx_req_data[k*512+:512]));
    end
  endgenerate
  a_ltx_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltx_rsp_valid && !ltx_rsp_ready |=> ltx_rsp_valid && $stable(
      ltx_rsp_payload
  ));
  a_ltx_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltx_dat_valid && !ltx_dat_ready |=> ltx_dat_valid && $stable(
      ltx_dat_payload
  ));
  a_rsp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rsp_out_valid && !trk_rsp_out_ready |=> trk_rsp_out_valid && $stable(
      trk_rsp_out_payload
  ));
  a_dat_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dat_out_valid && !trk_dat_out_ready |=> trk_dat_out_valid && $stable(
      trk_dat_out_payload
  ));
  a_snp_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_out_valid && !trk_snp_out_ready |=> trk_snp_out_valid && $stable(
      trk_snp_out_payload
  ));

  // Check in reset from the first clock edge in reset
  logic reset_seen;
  /* verilator lint_off PINCONNECTEMPTY */
  mcb_sva_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .checking  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_out_valid_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      (ltx_req_valid == '0) && !ltx_rsp_valid && !ltx_dat_valid && !trk_rsp_out_valid &&
      !trk_dat_out_valid && !trk_snp_out_valid && (snp_credit_free == '0));

  // Keep one live entry per line
  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice(ent_valid, ent_line));

  // Allocate no entry for a live line
  a_alloc_line_untracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> !line_live(ent_valid, ent_line, alloc_line));

  // Hold the input for its line only while the same-line store is full, or for a WriteBack
  a_req_line_held_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_valid && !trk_req_ready && line_hit |-> store_full || line_wb);

  // Track the links that have been UP or DOWN since reset
  logic [NUM_LINKS-1:0] link_opened_q;
  logic [NUM_LINKS-1:0] over_share;
  logic [NUM_LINKS-1:0] count_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_opened_q <= '0;
    end else begin
      link_opened_q <= link_opened_q | link_up | link_down;
    end
  end

  // Count the live entries of each link against its share and its count
  always_comb begin
    for (int l = 0; l < NUM_LINKS; l++) begin
      int held;
      int count;
      logic waiting;
      held = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_valid[e] && (ent_link[e*2+:2] == l[1:0])) held++;
      end
      count = int'(wait_count[l*WAIT_W+:WAIT_W]);
      waiting = !link_opened_q[l] && !link_up[l] && !link_down[l];
      over_share[l] = waiting && (held > WAIT_ENTRIES);
      count_off[l] = (count > WAIT_ENTRIES) || (link_full[l] != (count == WAIT_ENTRIES)) ||
          (waiting && (held > count));
    end
  end

  // Keep a link that is not yet UP or DOWN within its share of entries
  a_link_share :
  assert property (@(posedge clk) disable iff (!rst_n) over_share == '0);
  a_link_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_off == '0);

  // Allocate only a free entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> free_valid && !ent_valid[free_idx]);
  a_free_pick_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !ent_valid[free_idx]);
  a_req_taken_into_entry_or_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_valid && trk_req_ready |-> (line_hit ? store_fire : alloc_fire));

  // Keep entry flags consistent
  a_ack_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_valid & ent_ack & ~ent_data) == '0);
  a_wd_only_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_valid & ent_wd & ~ent_wb) == '0);

  // Retire a read on forwarded data only with the home's Comp
  a_fwd_read_has_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_retire && ent_fwd[ack_idx] |-> ent_comp[ack_idx] || comp_same);

  // Send each WriteBack once, into a queue with room, and never one completed here
  a_wb_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> ent_valid[sent_idx] && ent_wb[sent_idx] && !ent_sent[sent_idx]);
  a_wb_sent_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> ent_wd[sent_idx] || (wd_fire && (sent_idx == wd_idx)));
  a_wb_given_beat_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> !ent_comp[sent_idx] && !(wd_given && (sent_idx == wd_idx)));
  // Complete a given WriteBack with err when its link was DOWN at the beat, and never with err
  // while its link is not DOWN
  a_wb_given_comp_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rsp_out_valid && (trk_rsp_out_payload[24:23] == MCB_DRSP_COMP) &&
      (trk_rsp_out_payload[12:3] < 10'(ENTRIES)) && local_done[trk_rsp_out_payload[3+:EW]] |->
      (local_down[trk_rsp_out_payload[3+:EW]] ? trk_rsp_out_payload[0] :
       (!trk_rsp_out_payload[0] ||
        link_down[int'(ent_link[trk_rsp_out_payload[3+:EW]*2+:2])%NUM_LINKS])));
  a_wb_send_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_push |-> send_room[int'(send_link)%NUM_LINKS] && (int'(send_link) < NUM_LINKS));

  // Share the line buffer port one access at a time
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wd_fire, wb_rd_grant, lb_rd_grant}
  ));
  a_ram_write_is_wd :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ram_ce && wd_fire);

  // Look for a snoop that waits to read the buffer of an entry in the free pool
  function automatic logic buffer_pooled(input logic [TOTAL-1:0] waiting,
                                         input logic [EW-1:0] wait_idx[TOTAL],
                                         input logic [ENTRIES-1:0] pool);
    logic found;
    found = 1'b0;
    for (int t = 0; t < TOTAL; t++) begin
      if (waiting[t] && pool[wait_idx[t]]) found = 1'b1;
    end
    return found;
  endfunction

  // Give a WriteBack's buffered data to one snoop only, and keep the entry out of use until then.
  // A link-down can retire the WriteBack before the read, so the entry need not be live.
  a_buffer_answers_once :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_grant |-> !answered_seen[lb_rd_idx]);
  a_buffer_answer_of_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_rd_grant |-> !free_request[lb_rd_idx] && ent_wb[lb_rd_idx] && ent_wd[lb_rd_idx]);
  a_buffer_kept_for_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) !buffer_pooled(rs_ans_lb, rs_wait, free_request));
  a_buffer_read_for_waiting_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_grant |-> lb_pick_waiting);
  a_answered_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ent_answered ^ given_seen) & ent_valid) == '0);

  // Keep a WriteBack or Evict live until the die has taken its Comp
  a_wbev_live_until_die_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(ent_valid) & ~$past(ent_read) & ~ent_valid & ~die_comp_seen) == '0);

  // Always take a remote snoop with a valid opcode, as credits promise
  a_snoop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_snp_valid |-> lrx_snp_ready);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind mcb_out_tracker mcb_out_tracker_sva #(
    .NUM_LINKS   (NUM_LINKS),
    .ENTRIES     (ENTRIES),
    .RSNP_ENTRIES(RSNP_ENTRIES),
    .WAIT_ENTRIES(WAIT_ENTRIES)
) u_mcb_out_tracker_sva (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .link_down(link_down),
    .link_full(trk_req_link_full),
    .wait_count(u_wait.wait_count_q),
    .trk_req_valid(trk_req_valid),
    .trk_req_ready(trk_req_ready),
    .alloc_line(req_line),
    .line_hit(u_wait.line_hit_q),
    .line_wb(u_wait.line_wb_q),
    .store_full(&u_wait.slot_valid_q),
    .store_fire(u_wait.store_fire),
    .ltx_req_valid(ltx_req_valid),
    .ltx_req_ready(ltx_req_ready),
    .ltx_req_hdr(ltx_req_hdr),
    .ltx_req_data(ltx_req_data),
    .ltx_rsp_valid(ltx_rsp_valid),
    .ltx_rsp_ready(ltx_rsp_ready),
    .ltx_rsp_payload({ltx_rsp_link, ltx_rsp_hdr}),
    .ltx_dat_valid(ltx_dat_valid),
    .ltx_dat_ready(ltx_dat_ready),
    .ltx_dat_payload({ltx_dat_link, ltx_dat_data, ltx_dat_hdr}),
    .trk_rsp_out_valid(trk_rsp_out_valid),
    .trk_rsp_out_ready(trk_rsp_out_ready),
    .trk_rsp_out_payload({
      trk_rsp_out_opcode, trk_rsp_out_txnid, trk_rsp_out_dbid, trk_rsp_out_state, trk_rsp_out_err
    }),
    .trk_dat_out_valid(trk_dat_out_valid),
    .trk_dat_out_ready(trk_dat_out_ready),
    .trk_dat_out_payload({
      trk_dat_out_opcode,
      trk_dat_out_txnid,
      trk_dat_out_dbid,
      trk_dat_out_state,
      trk_dat_out_dirty,
      trk_dat_out_err,
      trk_dat_out_data
    }),
    .trk_snp_out_valid(trk_snp_out_valid),
    .trk_snp_out_ready(trk_snp_out_ready),
    .trk_snp_out_payload({trk_snp_out_opcode, trk_snp_out_addr, trk_snp_out_txnid}),
    .ent_valid(ent_valid_q),
    .ent_line(ent_line_q),
    .ent_data(ent_data_q),
    .ent_comp(ent_comp_q),
    .ent_fwd(ent_fwd_q),
    .ack_retire(u_comp.ack_retire),
    .comp_same(u_comp.comp_same),
    .ack_idx(ack_idx),
    .ent_ack(ent_ack_q),
    .ent_wd(ent_wd_q),
    .ent_wb(ent_wb),
    .free_valid(u_wait.free_valid),
    .free_idx(free_idx),
    .free_request(u_wait.u_free_pick.request),
    .alloc_fire(alloc_fire),
    .wd_fire(wd_fire),
    .wd_given(wd_given),
    .wd_idx(wd_idx),
    .ent_link(ent_link_q),
    .ent_sent(ent_sent_q),
    .sent_valid(sent_valid),
    .sent_idx(sent_idx),
    .send_push(u_wb.send_in_valid),
    .send_link(u_wb.send_in_link),
    .send_room(u_wb.send_in_ready),
    .ram_ce(u_wb.u_line_ram.ce),
    .ram_we(u_wb.u_line_ram.we),
    .wb_rd_grant(u_wb.rd_grant),
    .lb_rd_grant(lb_rd_grant),
    .lb_rd_idx(lb_rd_idx),
    .lb_pick_waiting(u_rsnp.u_state.rs_ans_lb[u_rsnp.lb_pick_idx]),
    .rs_ans_lb(u_rsnp.u_state.rs_ans_lb),
    .rs_wait(u_rsnp.u_state.rs_wait_q),
    .ent_answered(ent_answered_q),
    .comp_wbev(comp_wbev),
    .ent_given(ent_given),
    .alloc_given(alloc_given),
    .die_comp_valid(trk_die_comp_valid),
    .die_comp_dbid(trk_die_comp_dbid),
    .ent_read(ent_read),
    .issue_sent(u_issue.issue_sent),
    .issue_idx(u_issue.issue_idx),
    .ldat_fire(ldat_fire),
    .ldat_stray(ldat_stray),
    .ldat_idx(ldat_idx),
    .lrx_dat_link(lrx_dat_link),
    .comp_read(comp_read),
    .comp_lost(comp_lost),
    .lrsp_idx(lrsp_idx),
    .comp_fwd_link(u_comp.lrsp_fwd_link),
    .down_take(u_comp.down_take),
    .down_idx(down_idx),
    .lrx_snp_valid(lrx_snp_valid),
    .lrx_snp_ready(lrx_snp_ready),
    .snp_credit_free(snp_credit_free)
);
