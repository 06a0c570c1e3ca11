// Inbound proxy request intake and activation

module mcb_in_proxy_accept #(
    parameter integer ENTRIES = 128,
    parameter integer RETRY_PASS = 3,
    parameter integer FILTER_SETS = 4096
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // Remote requests
    input  wire                           lrx_req_valid,
    output wire                           lrx_req_ready,
    input  wire [                  127:0] lrx_req_hdr,
    input  wire [                    1:0] lrx_req_link,
    input  wire                           link_write_ready,
    output wire                           s0_new,
    output wire                           s0_candidate,
    output wire [                    4:0] s0_op,
    output wire                           s0_op_good,
    output wire                           s0_read,
    output wire [                   41:0] s0_line,
    output wire [                    9:0] s0_txnid,
    output wire                           entry_available,
    output wire [    $clog2(ENTRIES)-1:0] entry_index,
    output wire [      $clog2(ENTRIES):0] entry_free_count,
    input  wire                           entry_push,
    input  wire [    $clog2(ENTRIES)-1:0] entry_push_index,
    output wire [                   47:0] prx_sq_addr,
    // Waiting entries
    input  wire [            ENTRIES-1:0] retry_request,
    output wire                           retry_load,
    output wire [    $clog2(ENTRIES)-1:0] retry_load_index,
    output wire                           retry_valid,
    // Entry table
    input  wire [         ENTRIES*42-1:0] ent_line,
    input  wire [          ENTRIES*2-1:0] ent_link,
    input  wire [          ENTRIES*3-1:0] ent_op,
    input  wire [         ENTRIES*42-1:0] ent_victim_line,
    input  wire [            ENTRIES-1:0] ent_valid,
    input  wire [            ENTRIES-1:0] ent_active,
    input  wire [            ENTRIES-1:0] ent_taken,
    input  wire [            ENTRIES-1:0] ent_victim_busy,
    // Holds on the line
    input  wire                           flt_victim_valid,
    input  wire [                   41:0] flt_victim_line,
    input  wire                           grant_hold,
    input  wire                           grant_available,
    input  wire                           se_sq_hit,
    input  wire                           take_valid,
    input  wire [    $clog2(ENTRIES)-1:0] take_index,
    input  wire                           req_out_free,
    // Victim veto for the ALLOC whose set the filter reads
    input  wire                           flt_answer,
    input  wire [    $clog2(ENTRIES)-1:0] flt_answer_index,
    input  wire                           flt_check_valid,
    input  wire [$clog2(FILTER_SETS)-1:0] flt_check_set,
    input  wire [    $clog2(ENTRIES)-1:0] flt_check_tag,
    output reg                            prx_victim_block,
    output reg                            veto_retry,
    output wire                           first_answer,
    // Sets closed behind a refused allocation
    input  wire                           alloc_refused,
    input  wire                           alloc_served,
    output reg  [            ENTRIES-1:0] set_wake,
    // Activation stage
    output reg  [    $clog2(ENTRIES)-1:0] s1_index_q,
    output reg  [                   41:0] s1_line_q,
    output reg  [                    1:0] s1_link_q,
    output reg  [                    2:0] s1_op_q,
    output wire                           s1_read,
    output wire                           s1_activate,
    output wire                           s1_direct,
    output wire                           s1_grant_wait
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mcb_defs.vh"
  `include "mcb_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IndexW = $clog2(ENTRIES);
  localparam integer LineW = MCB_LINE_ADDR_W;
  localparam integer PassW = $clog2(RETRY_PASS + 1);
  localparam integer SetW = $clog2(FILTER_SETS);

  reg     [  PassW-1:0] retry_count_q;
  wire                  retry_turn;
  wire    [ IndexW-1:0] retry_index;
  reg                   s1_valid_q;
  reg                   s1_active_hit;
  reg                   s1_victim_hit;
  wire                  s1_live;

  // Entries active whose first filter operation is not yet answered, and the veto compare
  reg     [ENTRIES-1:0] ent_unmarked_q;
  reg                   unmarked_hit;
  wire                  candidate_hit;
  reg                   candidate_veto_q;
  wire                  check_refused;

  // Entries whose allocation was answered RETRY and has no way yet
  reg     [ENTRIES-1:0] ent_refused_q;
  reg     [ENTRIES-1:0] ent_set_wait_q;
  reg     [ENTRIES-1:0] ent_woken_q;
  reg                   s1_set_refused;
  wire                  s1_woken;
  wire                  s0_woken;
  wire                  s1_set_closed;
  wire                  s1_set_wait;
  reg                   set_open_valid_q;
  reg     [   SetW-1:0] set_open_set_q;
  reg                   set_open_refused;
  reg     [ENTRIES-1:0] set_open_match;

  integer               i;

  // Take a remote request into a free entry
  assign s0_op = lrx_req_hdr[MCB_HDR_OP_LSB+:MCB_LOP_W];
  assign s0_op_good = (s0_op >= MCB_LOP_READ_SHARED) && (s0_op <= MCB_LOP_EVICT);
  assign s0_line = lrx_req_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W+:LineW];
  assign s0_txnid = lrx_req_hdr[MCB_HDR_TXNID_LSB+:MCB_TXNID_W];
  assign s0_read = (s0_op == MCB_LOP_READ_SHARED) || (s0_op == MCB_LOP_READ_UNIQUE) ||
      (s0_op == MCB_LOP_CLEAN_UNIQUE);
  assign lrx_req_ready = link_write_ready && !retry_turn;
  assign s0_new = lrx_req_valid && lrx_req_ready;
  assign s0_candidate = !s0_new && retry_valid;

  // Give a waiting entry the activation stage after RETRY_PASS new requests went ahead of it.
  // The link input stalls for that cycle, so continuous input cannot starve a retry.
  assign retry_turn = retry_valid && (retry_count_q == RETRY_PASS[PassW-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_count_q <= {PassW{1'b0}};
    end else if (s0_candidate) begin
      retry_count_q <= {PassW{1'b0}};
    end else if (retry_valid && s0_new) begin
      retry_count_q <= retry_count_q + 1'b1;
    end
  end

  assign prx_sq_addr = s0_new ? {s0_line, 6'd0} : {ent_line[LineW*retry_index+:LineW], 6'd0};

  mcb_in_proxy_free #(
      .N(ENTRIES)
  ) u_entry_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (s0_new),
      .available (entry_available),
      .pop_index (entry_index),
      .push      (entry_push),
      .push_index(entry_push_index),
      .count     (entry_free_count)
  );

  // Candidates for another activation attempt
  mcb_rr_pick #(
      .N(ENTRIES)
  ) u_retry_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (retry_request),
      .take      (s0_candidate),
      .load      (retry_load),
      .load_index(retry_load_index),
      .pick_valid(retry_valid),
      .pick_index(retry_index)
  );

  // Activation stage register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_index_q <= {IndexW{1'b0}};
      s1_line_q  <= {LineW{1'b0}};
      s1_link_q  <= 2'd0;
      s1_op_q    <= 3'd0;
    end else begin
      s1_valid_q <= (s0_new && s0_op_good) || s0_candidate;
      if (s0_new) begin
        s1_index_q <= entry_index;
        s1_line_q  <= s0_line;
        s1_link_q  <= lrx_req_link;
        s1_op_q    <= s0_op[2:0];
      end else if (s0_candidate) begin
        s1_index_q <= retry_index;
        s1_line_q  <= ent_line[LineW*retry_index+:LineW];
        s1_link_q  <= ent_link[2*retry_index+:2];
        s1_op_q    <= ent_op[3*retry_index+:3];
      end
    end
  end

  // Compare the line with every active transaction and back-invalidation
  always @(*) begin
    s1_active_hit = 1'b0;
    s1_victim_hit = flt_victim_valid && (flt_victim_line == s1_line_q);
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (ent_valid[i] && ent_active[i] && (ent_line[LineW*i+:LineW] == s1_line_q)) begin
        s1_active_hit = 1'b1;
      end
      if (ent_victim_busy[i] && (ent_victim_line[LineW*i+:LineW] == s1_line_q)) begin
        s1_victim_hit = 1'b1;
      end
    end
  end

  // Compare the set with every refused allocation
  always @(*) begin
    s1_set_refused = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (ent_valid[i] && ent_refused_q[i] &&
          (ent_line[LineW*i+:SetW] == s1_line_q[SetW-1:0])) begin
        s1_set_refused = 1'b1;
      end
    end
  end

  // Hold every request kind in a closed set unless it was woken by the set's last opening. Woken
  // entries pass a later closing, so they are never held twice in a row.
  assign s1_woken = ent_woken_q[s1_index_q];
  assign s0_woken = s0_candidate && ent_woken_q[retry_index];
  assign s1_set_closed = s1_set_refused && !s1_woken;

  // Activate when nothing holds the line or its set and a grant entry is free for a read
  assign s1_read = (s1_op_q == MCB_LOP_READ_SHARED[2:0]) ||
      (s1_op_q == MCB_LOP_READ_UNIQUE[2:0]) || (s1_op_q == MCB_LOP_CLEAN_UNIQUE[2:0]);
  assign s1_live = s1_valid_q && ent_valid[s1_index_q] && !ent_active[s1_index_q] &&
      !ent_taken[s1_index_q] && !(take_valid && (take_index == s1_index_q));
  assign s1_activate = s1_live && !s1_active_hit && !s1_victim_hit && !grant_hold &&
      !se_sq_hit && !s1_set_closed && (!s1_read || grant_available);
  assign s1_set_wait = s1_live && s1_set_closed;
  assign s1_direct = s1_activate && s1_read && req_out_free;
  assign s1_grant_wait = s1_live && s1_read && !grant_available;

  // Refuse a victim to the ALLOC in the filter's address stage while its set has an entry that
  // is active without a mark, activates now, or is at s0. The veto is registered, so it meets the
  // ALLOC in the compare stage. A request at s0 can activate before the answer names its line.
  always @(*) begin
    unmarked_hit = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (ent_unmarked_q[i] && (ent_line[LineW*i+:SetW] == flt_check_set) &&
          (i[IndexW-1:0] != flt_check_tag)) begin
        unmarked_hit = 1'b1;
      end
    end
  end

  // Count only woken requests at s0 and s1 against an ALLOC that was refused before. Its set stays
  // closed until its own answer, so no other request of the set can activate ahead of it.
  assign check_refused = ent_refused_q[flt_check_tag] && ent_valid[flt_check_tag];
  assign candidate_hit =
      (s1_activate && (s1_line_q[SetW-1:0] == flt_check_set) && (!check_refused || s1_woken)) ||
      ((s0_new || s0_candidate) && (prx_sq_addr[MCB_LINE_OFFSET_W+:SetW] == flt_check_set) &&
      (!check_refused || s0_woken));
  assign first_answer = flt_answer && ent_unmarked_q[flt_answer_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_unmarked_q <= {ENTRIES{1'b0}};
      prx_victim_block <= 1'b0;
      candidate_veto_q <= 1'b0;
      veto_retry <= 1'b0;
    end else begin
      // Track entries from activation to their first filter answer
      if (s1_activate) begin
        ent_unmarked_q[s1_index_q] <= 1'b1;
      end
      if (flt_answer) begin
        ent_unmarked_q[flt_answer_index] <= 1'b0;
      end
      if (s0_new) begin
        ent_unmarked_q[entry_index] <= 1'b0;
      end

      // Send an ALLOC vetoed only for a request in the activation stages again on RETRY
      prx_victim_block <= flt_check_valid && (unmarked_hit || candidate_hit);
      candidate_veto_q <= flt_check_valid && !unmarked_hit && candidate_hit;
      veto_retry <= candidate_veto_q;
    end
  end

  // Close a set at a RETRY answer and open it when every refused allocation of the set has a way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_refused_q    <= {ENTRIES{1'b0}};
      ent_set_wait_q   <= {ENTRIES{1'b0}};
      ent_woken_q      <= {ENTRIES{1'b0}};
      set_open_valid_q <= 1'b0;
      set_open_set_q   <= {SetW{1'b0}};
    end else begin
      if (alloc_refused) begin
        ent_refused_q[flt_answer_index] <= 1'b1;
      end
      if (alloc_served) begin
        ent_refused_q[flt_answer_index] <= 1'b0;
      end
      if (s0_new) begin
        ent_refused_q[entry_index] <= 1'b0;
      end
      if (entry_push) begin
        ent_refused_q[entry_push_index] <= 1'b0;
      end

      // Trade the hold for the woken flag at the opening
      ent_set_wait_q <= ent_set_wait_q & ~set_wake;
      ent_woken_q    <= ent_woken_q | set_wake;
      if (s1_set_wait) begin
        ent_set_wait_q[s1_index_q] <= 1'b1;
      end
      if (s1_activate) begin
        ent_set_wait_q[s1_index_q] <= 1'b0;
        ent_woken_q[s1_index_q]    <= 1'b0;
      end
      if (s0_new) begin
        ent_set_wait_q[entry_index] <= 1'b0;
        ent_woken_q[entry_index]    <= 1'b0;
      end
      if (entry_push) begin
        ent_set_wait_q[entry_push_index] <= 1'b0;
        ent_woken_q[entry_push_index]    <= 1'b0;
      end

      // Check the served entry's set once its flag is clear
      set_open_valid_q <= alloc_served && ent_refused_q[flt_answer_index];
      if (alloc_served) begin
        set_open_set_q <= ent_line[LineW*flt_answer_index+:SetW];
      end
    end
  end

  // Wake the entries held on the set if it has no refused allocation left
  always @(*) begin
    set_open_refused = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      set_open_match[i] = ent_valid[i] && (ent_line[LineW*i+:SetW] == set_open_set_q);
      if (set_open_match[i] && ent_refused_q[i]) begin
        set_open_refused = 1'b1;
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      set_wake[i] = set_open_valid_q && !set_open_refused && set_open_match[i] && ent_set_wait_q[i];
    end
  end

  // Header fields the proxy does not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_hdr = &{
    1'b0,
    lrx_req_hdr[127:MCB_HDR_ADDR_LSB+MCB_ADDR_W],
    lrx_req_hdr[MCB_HDR_ADDR_LSB+MCB_LINE_OFFSET_W-1:MCB_HDR_TXNID_LSB+MCB_TXNID_W],
    lrx_req_hdr[MCB_HDR_TXNID_LSB-1:MCB_LOP_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
