// Inbound proxy checker

module mcb_in_proxy_sva #(
    parameter int NUM_LINKS = 1,
    parameter int ENTRIES = 128,
    parameter int GRANT_ENTRIES = 128,
    parameter int RETRY_PASS = 3
) (
    input logic clk,
    input logic rst_n,

    // Streams out of the proxy
    input logic         prx_req_out_valid,
    input logic         prx_req_out_ready,
    input logic [  2:0] prx_req_out_opcode,
    input logic [ 47:0] prx_req_out_addr,
    input logic [  9:0] prx_req_out_txnid,
    input logic         prx_rsp_out_valid,
    input logic         prx_rsp_out_ready,
    input logic [  9:0] prx_rsp_out_txnid,
    input logic [  6:0] prx_rsp_out_entry,
    input logic         prx_dat_out_valid,
    input logic         prx_dat_out_ready,
    input logic [  9:0] prx_dat_out_txnid,
    input logic [511:0] prx_dat_out_data,
    input logic         ltx_rsp_valid,
    input logic         ltx_rsp_ready,
    input logic [127:0] ltx_rsp_hdr,
    input logic [  1:0] ltx_rsp_link,
    input logic         ltx_dat_valid,
    input logic         ltx_dat_ready,
    input logic [127:0] ltx_dat_hdr,
    input logic [511:0] ltx_dat_data,
    input logic [  1:0] ltx_dat_link,
    input logic         flt_req_valid,
    input logic         flt_req_ready,
    input logic [  1:0] flt_req_op,
    input logic [ 47:0] flt_req_addr,
    input logic [  7:0] flt_req_tag,
    input logic         flt_req_u_write,
    input logic         flt_free_valid,
    input logic [  7:0] flt_free_tag,
    input logic         flt_rsp_valid,
    input logic [  7:0] flt_rsp_tag,
    input logic [  1:0] flt_rsp_status,
    input logic [ 47:0] flt_rsp_victim_addr,
    input logic         se_req_valid,
    input logic         se_req_ready,
    input logic [ 47:0] se_req_addr,
    input logic [  6:0] se_req_entry,

    // Streams into the proxy
    input logic lrx_req_valid,
    input logic lrx_req_ready,
    input logic retry_valid,
    input logic retry_take,
    input logic prx_wb_data_valid,
    input logic se_wb_take_valid,
    input logic [NUM_LINKS-1:0] req_credit_free,

    // Entry table
    input logic [        ENTRIES-1:0] ent_valid,
    input logic [        ENTRIES-1:0] ent_active,
    input logic [        ENTRIES-1:0] ent_read,
    input logic [        ENTRIES-1:0] ent_decided,
    input logic [        ENTRIES-1:0] ent_alloc_done,
    input logic [        ENTRIES-1:0] ent_granted,
    input logic [        ENTRIES-1:0] ent_reserved,
    input logic [        ENTRIES-1:0] ent_released,
    input logic [        ENTRIES-1:0] ent_wb,
    input logic [        ENTRIES-1:0] ent_presented,
    input logic [     ENTRIES*42-1:0] ent_line,
    input logic [        ENTRIES-1:0] ent_taken,
    input logic [        ENTRIES-1:0] ent_takeable,
    input logic                       take_ok,
    input logic                       entry_pop,
    input logic                       entry_available,
    input logic [$clog2(ENTRIES)-1:0] entry_index,
    input logic [  $clog2(ENTRIES):0] entry_free_count,
    input logic                       entry_retire,
    input logic [$clog2(ENTRIES)-1:0] entry_retire_index,
    input logic                       ack_load,
    input logic [$clog2(ENTRIES)-1:0] ack_load_index,
    input logic [        ENTRIES-1:0] ent_ack_sent,
    input logic [        ENTRIES-1:0] ent_wd_out,
    input logic                       ack_sent_valid,
    input logic [$clog2(ENTRIES)-1:0] ack_sent_index,
    input logic                       wd_sent_valid,
    input logic [$clog2(ENTRIES)-1:0] wd_sent_index,
    input logic                       rsp_held,
    input logic [$clog2(ENTRIES)-1:0] rsp_held_index,
    input logic [        ENTRIES-1:0] rsp_flag,

    // Grant table
    input logic [GRANT_ENTRIES-1:0] grant_valid,
    input logic                     grant_reserve,
    input logic                     grant_available,
    input logic [$clog2(GRANT_ENTRIES)-1:0] grant_reserve_index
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

  // Handshakes: valid holds and the payload is stable until taken
  a_req_out_held :
  assert property (@(posedge clk) disable iff (!checking)
      prx_req_out_valid && !prx_req_out_ready |=> prx_req_out_valid &&
      $stable(
      {prx_req_out_opcode, prx_req_out_addr, prx_req_out_txnid}
  ));
  a_rsp_out_held :
  assert property (@(posedge clk) disable iff (!checking)
      prx_rsp_out_valid && !prx_rsp_out_ready |=> prx_rsp_out_valid && $stable(
      {prx_rsp_out_txnid, prx_rsp_out_entry}
  ));
  a_dat_out_held :
  assert property (@(posedge clk) disable iff (!checking)
      prx_dat_out_valid && !prx_dat_out_ready |=> prx_dat_out_valid &&
      $stable(
      {prx_dat_out_txnid, prx_dat_out_data}
  ));
  a_ltx_rsp_held :
  assert property (@(posedge clk) disable iff (!checking)
      ltx_rsp_valid && !ltx_rsp_ready |=> ltx_rsp_valid && $stable(
      {ltx_rsp_hdr, ltx_rsp_link}
  ));
  a_ltx_dat_held :
  assert property (@(posedge clk) disable iff (!checking)
      ltx_dat_valid && !ltx_dat_ready |=> ltx_dat_valid &&
      $stable(
      {ltx_dat_hdr, ltx_dat_data, ltx_dat_link}
  ));
  a_flt_req_held :
  assert property (@(posedge clk) disable iff (!checking)
      flt_req_valid && !flt_req_ready |=> flt_req_valid &&
      $stable(
      {flt_req_op, flt_req_addr, flt_req_tag}
  ));
  a_se_req_held :
  assert property (@(posedge clk) disable iff (!checking)
      se_req_valid && !se_req_ready |=> se_req_valid && $stable(
      {se_req_addr, se_req_entry}
  ));

  // Entry table: a credit always finds a free entry, and the free count matches
  int unsigned valid_count;
  always_comb valid_count = $countones(ent_valid);

  a_entry_available :
  assert property (@(posedge clk) disable iff (!checking) entry_pop |-> entry_available);
  a_entry_was_free :
  assert property (@(posedge clk) disable iff (!checking) entry_pop |-> !ent_valid[entry_index]);
  a_entry_count :
  assert property (@(posedge clk) disable iff (!checking)
      int'(entry_free_count) + int'(valid_count) == ENTRIES);
  a_credit_one_link :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(req_credit_free));
  a_req_handshake_pops :
  assert property (@(posedge clk) disable iff (!checking)
      (lrx_req_valid && lrx_req_ready) == entry_pop);

  // A waiting entry gets the activation stage within RETRY_PASS new requests
  a_retry_not_starved :
  assert property (@(posedge clk) disable iff (!checking)
      (retry_valid && !retry_take) [* RETRY_PASS] |=> retry_take);
  a_retry_take_valid :
  assert property (@(posedge clk) disable iff (!checking) retry_take |-> retry_valid);

  // One active transaction per line
  logic line_twice;
  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (ent_valid[i] && ent_active[i] && ent_valid[j] && ent_active[j] &&
            (ent_line[42*i+:42] == ent_line[42*j+:42])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!checking) !line_twice);
  a_active_is_valid :
  assert property (@(posedge clk) disable iff (!checking) (ent_active & ~ent_valid) == '0);

  // The CompAck to the local home waits for the grant and the allocation
  a_ack_after_grant :
  assert property (@(posedge clk) disable iff (!checking)
      ack_load |-> ent_read[ack_load_index] && ent_decided[ack_load_index] &&
      ent_granted[ack_load_index] && ent_alloc_done[ack_load_index]);

  // An entry keeps its grant from the CompAck's take until the CompAck has left on die_rsp_out
  wire [$clog2(ENTRIES)-1:0] ack_out_index = prx_rsp_out_entry[$clog2(ENTRIES)-1:0];

  a_ack_out_entry_held :
  assert property (@(posedge clk) disable iff (!checking)
      prx_rsp_out_valid |-> (int'(prx_rsp_out_entry) < ENTRIES) && ent_valid[ack_out_index] &&
      ent_read[ack_out_index] && ent_granted[ack_out_index] && !ent_ack_sent[ack_out_index]);
  a_ack_sent_owed :
  assert property (@(posedge clk) disable iff (!checking)
      ack_sent_valid |-> ent_valid[ack_sent_index] && ent_read[ack_sent_index] &&
      ent_granted[ack_sent_index] && !ent_ack_sent[ack_sent_index]);

  // An entry whose WriteData has not left on die_dat_out is not freed
  a_wd_sent_owed :
  assert property (@(posedge clk) disable iff (!checking)
      wd_sent_valid |-> ent_valid[wd_sent_index] && ent_wd_out[wd_sent_index]);
  a_free_after_wd :
  assert property (@(posedge clk) disable iff (!checking)
      entry_retire |-> !ent_wd_out[entry_retire_index]);

  // The Comp pick keeps its request until taken, so it never holds a stale entry
  a_rsp_pick_live :
  assert property (@(posedge clk) disable iff (!checking)
      rsp_held |-> rsp_flag[rsp_held_index] && ent_valid[rsp_held_index]);

  // The grant is recorded before the CompData leaves
  wire [9:0] dat_dbid = ltx_dat_hdr[33:24];
  a_compdata_recorded :
  assert property (@(posedge clk) disable iff (!checking)
      ltx_dat_valid |-> (int'(dat_dbid) < GRANT_ENTRIES) && grant_valid[dat_dbid[$clog2(
      GRANT_ENTRIES
  )-1:0]]);
  a_grant_reserve :
  assert property (@(posedge clk) disable iff (!checking) grant_reserve |-> grant_available);

  // The grant line is written at reservation, so the index must not hold a live grant
  a_grant_reserve_idle :
  assert property (@(posedge clk) disable iff (!checking)
      grant_reserve |-> !grant_valid[grant_reserve_index]);

  // A busy mark is freed once, after the grant of a read whose filter word needs no RELEASE,
  // or for a WriteBack that ends without its presence clear
  wire [$clog2(ENTRIES)-1:0] free_entry = flt_free_tag[$clog2(ENTRIES)-1:0];
  wire [$clog2(ENTRIES)-1:0] release_entry = flt_req_tag[$clog2(ENTRIES)-1:0];

  a_free_tag :
  assert property (@(posedge clk) disable iff (!checking)
      flt_free_valid |-> (int'(flt_free_tag) < ENTRIES));
  a_free_after_grant :
  assert property (@(posedge clk) disable iff (!checking)
      flt_free_valid |-> ent_valid[free_entry] && !ent_released[free_entry] &&
      ((ent_read[free_entry] && ent_decided[free_entry]) ||
      (ent_wb[free_entry] && !ent_presented[free_entry])));
  a_free_no_word_change :
  assert property (@(posedge clk) disable iff (!checking)
      flt_free_valid |-> !ent_reserved[free_entry]);

  // In 4S every grant writes U, so a read always ends with RELEASE
  if (NUM_LINKS > 1) begin : g_no_free
    a_no_free_with_u :
    assert property (@(posedge clk) disable iff (!checking)
        flt_free_valid |-> !ent_read[free_entry]);
  end

  // A victim never has an active transaction whose filter work is still open
  wire [41:0] victim_line = flt_rsp_victim_addr[47:6];
  wire victim_answer = flt_rsp_valid && !flt_rsp_tag[7] && (flt_rsp_status == 2'd2);
  logic victim_open;
  always_comb begin
    victim_open = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (ent_valid[i] && ent_active[i] && !ent_released[i] && ent_line[42*i+:42] == victim_line)
        victim_open = 1'b1;
    end
  end

  a_victim_idle :
  assert property (@(posedge clk) disable iff (!checking) victim_answer |-> !victim_open);

  a_release_changes_word :
  assert property (@(posedge clk) disable iff (!checking)
      flt_req_valid && (flt_req_op == 2'd2) |-> (int'(flt_req_tag) < ENTRIES) &&
      ent_read[release_entry] && ent_decided[release_entry] &&
      ((NUM_LINKS > 1) || ent_reserved[release_entry]));
  // U is written by a grant's RELEASE only
  a_u_grant_only :
  assert property (@(posedge clk) disable iff (!checking)
      flt_req_valid && flt_req_u_write |-> (flt_req_op == 2'd2));

  a_read_released_before_retire :
  assert property (@(posedge clk) disable iff (!checking)
      entry_retire && ent_read[entry_retire_index] && ent_decided[entry_retire_index] |->
      ent_released[entry_retire_index]);

  // Each WriteData beat follows its WriteBack request
  int unsigned wb_offered;
  int unsigned wd_sent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_offered <= 0;
      wd_sent <= 0;
    end else begin
      if (prx_req_out_valid && prx_req_out_ready && prx_req_out_opcode == 3'd3)
        wb_offered <= wb_offered + 1;
      if (prx_dat_out_valid && prx_dat_out_ready) wd_sent <= wd_sent + 1;
    end
  end

  a_wd_after_wb :
  assert property (@(posedge clk) disable iff (!checking)
      prx_dat_out_valid |-> wd_sent < wb_offered);

  // Taken WriteBack data comes back two cycles after the take
  a_take_latency :
  assert property (@(posedge clk) disable iff (!checking)
      se_wb_take_valid |-> ##2 prx_wb_data_valid);
  a_take_data_caused :
  assert property (@(posedge clk) disable iff (!checking) prx_wb_data_valid |-> $past(
      se_wb_take_valid, 2
  ));

  // A snoop takes only a WriteBack that is not presented, and a taken one is never presented
  a_take_finds_writeback :
  assert property (@(posedge clk) disable iff (!checking) se_wb_take_valid |-> take_ok);
  a_taken_not_presented :
  assert property (@(posedge clk) disable iff (!checking)
      prx_req_out_valid && (prx_req_out_opcode == 3'd3) && !prx_req_out_txnid[7] |->
      !ent_taken[prx_req_out_txnid[$clog2(ENTRIES)-1:0]] &&
      !ent_takeable[prx_req_out_txnid[$clog2(ENTRIES)-1:0]]);

  // Victim WriteBacks carry 128 plus the entry, own requests the entry
  a_req_txnid :
  assert property (@(posedge clk) disable iff (!checking)
      prx_req_out_valid |-> (prx_req_out_txnid[9:8] == 2'd0) &&
      (int'(prx_req_out_txnid[6:0]) < ENTRIES) &&
      (!prx_req_out_txnid[7] || prx_req_out_opcode == 3'd3));

endmodule

bind mcb_in_proxy mcb_in_proxy_sva #(
    .NUM_LINKS    (NUM_LINKS),
    .ENTRIES      (ENTRIES),
    .GRANT_ENTRIES(GRANT_ENTRIES),
    .RETRY_PASS   (RetryPass)
) u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .prx_req_out_valid (prx_req_out_valid),
    .prx_req_out_ready (prx_req_out_ready),
    .prx_req_out_opcode(prx_req_out_opcode),
    .prx_req_out_addr  (prx_req_out_addr),
    .prx_req_out_txnid (prx_req_out_txnid),
    .prx_rsp_out_valid (prx_rsp_out_valid),
    .prx_rsp_out_ready (prx_rsp_out_ready),
    .prx_rsp_out_txnid (prx_rsp_out_txnid),
    .prx_rsp_out_entry (prx_rsp_out_entry),
    .prx_dat_out_valid (prx_dat_out_valid),
    .prx_dat_out_ready (prx_dat_out_ready),
    .prx_dat_out_txnid (prx_dat_out_txnid),
    .prx_dat_out_data  (prx_dat_out_data),
    .ltx_rsp_valid     (ltx_rsp_valid),
    .ltx_rsp_ready     (ltx_rsp_ready),
    .ltx_rsp_hdr       (ltx_rsp_hdr),
    .ltx_rsp_link      (ltx_rsp_link),
    .ltx_dat_valid     (ltx_dat_valid),
    .ltx_dat_ready     (ltx_dat_ready),
    .ltx_dat_hdr       (ltx_dat_hdr),
    .ltx_dat_data      (ltx_dat_data),
    .ltx_dat_link      (ltx_dat_link),
    .flt_req_valid     (flt_req_valid),
    .flt_req_ready     (flt_req_ready),
    .flt_req_op        (flt_req_op),
    .flt_req_addr      (flt_req_addr),
    .flt_req_tag       (flt_req_tag),
    .flt_req_u_write   (flt_req_u_write),
    .flt_free_valid    (flt_free_valid),
    .flt_free_tag      (flt_free_tag),
    .flt_rsp_valid     (flt_rsp_valid),
    .flt_rsp_tag       (flt_rsp_tag),
    .flt_rsp_status    (flt_rsp_status),
    .flt_rsp_victim_addr(flt_rsp_victim_addr),
    .se_req_valid      (se_req_valid),
    .se_req_ready      (se_req_ready),
    .se_req_addr       (se_req_addr),
    .se_req_entry      (se_req_entry),
    .lrx_req_valid     (lrx_req_valid),
    .lrx_req_ready     (lrx_req_ready),
    .retry_valid       (retry_valid),
    .retry_take        (s0_candidate),
    .prx_wb_data_valid (prx_wb_data_valid),
    .se_wb_take_valid  (se_wb_take_valid),
    .req_credit_free   (req_credit_free),
    .ent_valid         (ent_valid_q),
    .ent_active        (ent_active_q),
    .ent_read          (ent_read),
    .ent_decided       (ent_decided_q),
    .ent_alloc_done    (ent_alloc_done_q),
    .ent_granted       (ent_granted_q),
    .ent_reserved      (ent_reserved_q),
    .ent_released      (ent_released_q),
    .ent_wb            (ent_wb),
    .ent_presented     (ent_presented_q),
    .ent_line          (ent_line),
    .ent_taken         (ent_taken_q),
    .ent_takeable      (ent_takeable),
    .take_ok           (take_ok),
    .entry_pop         (s0_new),
    .entry_available   (entry_available),
    .entry_index       (entry_index),
    .entry_free_count  (entry_free_count),
    .entry_retire      (free_valid && free_advance),
    .entry_retire_index(free_index),
    .ack_load          (ack_load),
    .ack_load_index    (ack_load_index),
    .ent_ack_sent      (u_state.ent_ack_sent_q),
    .ent_wd_out        (u_state.ent_wd_out_q),
    .ack_sent_valid    (fab_ack_sent_valid),
    .ack_sent_index    (fab_ack_sent_entry[IndexW-1:0]),
    .wd_sent_valid     (fab_wd_sent_valid),
    .wd_sent_index     (fab_wd_sent_entry[IndexW-1:0]),
    .rsp_held          (u_issue.rsp_valid),
    .rsp_held_index    (u_issue.rsp_index),
    .rsp_flag          (rsp_flag_q),
    .grant_valid       (grant_valid),
    .grant_reserve     (s1_activate && s1_read),
    .grant_available   (grant_available),
    .grant_reserve_index(grant_index)
);
